// AXI5 memory controller model

module cha_tb_memory
  import cha_pkg::*;
  import cha_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ar_valid_i,
    output logic        ar_ready_o,
    input  cha_axi_ax_t ar_i,
    output logic        r_valid_o,
    input  logic        r_ready_i,
    output cha_axi_r_t  r_o,
    input  logic        aw_valid_i,
    output logic        aw_ready_o,
    input  cha_axi_ax_t aw_i,
    input  logic        w_valid_i,
    output logic        w_ready_o,
    input  cha_axi_w_t  w_i,
    output logic        b_valid_o,
    input  logic        b_ready_i,
    output cha_axi_b_t  b_o
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    cha_line_t line;
    line_data_t data;
    line_poison_t poison;
    logic [BEATS-1:0] resp_error;
    longint unsigned due;
    longint unsigned accepted;
    int unsigned beat;
  } read_t;

  typedef struct {
    cha_line_t line;
    line_data_t data;
    line_mask_t strb;
    line_poison_t poison;
    bit resp_error;
    longint unsigned due;
  } write_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BE_W-1:0] strb;
    logic last;
    logic [POISON_W-1:0] poison;
  } w_beat_t;

  // Knobs
  int unsigned read_latency = 60;
  int unsigned read_jitter = 0;
  int unsigned write_latency = 20;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  // Most consecutive cycles a ready stays low or a due beat is held back, 0 for no limit
  int unsigned stall_max = 0;
  // Chance per cycle that a channel stops for a burst of 1 to burst_len cycles
  int unsigned burst_pct = 0;
  int unsigned burst_len = 0;
  bit reorder = 1;
  bit interleave = 0;
  int unsigned rpoison_pct = 0;
  int unsigned rresp_error_pct = 0;
  line_poison_t inject_poison[cha_line_t];
  bit inject_rresp[cha_line_t];
  logic [BEATS-1:0] inject_rresp_beats[cha_line_t];
  bit inject_bresp[cha_line_t];

  // State
  bit id_busy[NUM_IDS];
  read_t reads[$];
  int r_sel;
  cha_axi_ax_t aw_q[$];
  w_beat_t w_q[$];
  write_t writes[$];
  bit ar_presented;
  longint unsigned reads_accepted;
  longint unsigned writes_done;
  int unsigned reads_in_flight;
  int unsigned max_reads_in_flight;
  // AR handshakes that left MEM_READS reads in flight, counted as the cover point samples them
  int unsigned ar_at_mem_reads;

  int unsigned ar_low_run;
  int unsigned aw_low_run;
  int unsigned w_low_run;
  int unsigned r_gap_run;
  int unsigned b_gap_run;
  int unsigned ar_burst;
  int unsigned aw_burst;
  int unsigned w_burst;
  int unsigned r_burst;
  int unsigned b_burst;

  // Start a burst of stalls now and then
  function automatic void maybe_burst(inout int unsigned burst);
    if (burst_pct != 0 && chance(burst_pct)) burst = urange(1, burst_len);
  endfunction

  // A random stall that ends once it has lasted stall_max cycles, or a burst
  function automatic bit stall(int unsigned percent, inout int unsigned run,
                               inout int unsigned burst);
    bit stalled;
    if (burst != 0) begin
      burst--;
      run++;
      return 1;
    end
    stalled = chance(percent) && !(stall_max != 0 && run >= stall_max);
    run = stalled ? run + 1 : 0;
    maybe_burst(burst);
    return stalled;
  endfunction

  // Random ready, forced high once it has been low for stall_max cycles, low in a burst
  function automatic logic next_ready(int unsigned percent, inout int unsigned low_run,
                                      inout int unsigned burst);
    logic ready;
    if (burst != 0) begin
      burst--;
      low_run++;
      return 1'b0;
    end
    ready   = chance(percent) || (stall_max != 0 && low_run >= stall_max);
    low_run = ready ? 0 : low_run + 1;
    maybe_burst(burst);
    return ready;
  endfunction

  bit trace;

  initial begin
    trace = $test$plusargs("trace");
    ar_ready_o = 1'b0;
    r_valid_o = 1'b0;
    r_o = '0;
    aw_ready_o = 1'b0;
    w_ready_o = 1'b0;
    b_valid_o = 1'b0;
    b_o = '0;
    for (int i = 0; i < NUM_IDS; i++) id_busy[i] = 0;
    ar_presented = 0;
  end

  function automatic void check_burst(string channel, cha_axi_ax_t ax);
    if (ax.len != AXI_LINE_LEN || ax.size != AXI_BEAT_SIZE || ax.burst != AXI_BURST_INCR)
      fail($sformatf(
           "%s line 0x%0h: len %0d size %0d burst %0d, expected a two-beat INCR burst",
           channel,
           line_of(
               ax.addr
           ),
           ax.len,
           ax.size,
           ax.burst
           ));
    if (ax.addr[OFFSET_W-1:0] != '0)
      fail($sformatf("%s address 0x%0h not line aligned", channel, ax.addr));
  endfunction

  // Apply a write to the backing store with its strobes and poison
  function automatic void apply_write(write_t write);
    line_data_t   data;
    line_poison_t poison;
    data   = mem_read_data(write.line);
    poison = mem_read_poison(write.line);
    data   = merge_bytes(data, write.data, write.strb);
    for (int w = 0; w < LINE_WORDS; w++)
    poison[w] = poison_word(poison[w], write.poison[w], write.strb[8*w+:8]);
    mem_data[write.line]   = data;
    mem_poison[write.line] = poison;
    if (trace)
      note($sformatf(
           "memory: write line 0x%0h strobes %h poison %b", write.line, write.strb, write.poison));
    if (mem_writes.exists(write.line)) mem_writes[write.line]++;
    else mem_writes[write.line] = 1;
    writes_done++;
  endfunction

  // Pair the oldest AW with its two W beats
  function automatic void collect_write();
    write_t write;
    if (aw_q.size() == 0 || w_q.size() < BEATS) return;
    write.line = line_of(aw_q[0].addr);
    for (int b = 0; b < BEATS; b++) begin
      if (w_q[b].last != (b == BEATS - 1))
        fail($sformatf("W beat %0d of line 0x%0h has WLAST %0d", b, write.line, w_q[b].last));
      write.data[DATA_W*b+:DATA_W] = w_q[b].data;
      write.strb[BE_W*b+:BE_W] = w_q[b].strb;
      write.poison[POISON_W*b+:POISON_W] = w_q[b].poison;
    end
    write.due = cycle + write_latency;
    write.resp_error = inject_bresp.exists(write.line);
    inject_bresp.delete(write.line);
    void'(aw_q.pop_front());
    void'(w_q.pop_front());
    void'(w_q.pop_front());
    writes.push_back(write);
  endfunction

  // Errors the home must log for the beat being taken: RRESP on the first failing beat of a
  // read, RPOISON on every other beat with a poison bit set
  function automatic void log_read_errors(read_t read);
    logic [POISON_W-1:0] beat_poison;
    bit first_failing;
    beat_poison   = read.poison[POISON_W*read.beat+:POISON_W];
    first_failing = read.resp_error[read.beat] && (read.beat == 0 || !read.resp_error[0]);
    if (first_failing) ref_model.on_read_error(ERR_MEM_RRESP, read.line, read.id, read.accepted);
    else if (beat_poison != '0)
      ref_model.on_read_error(ERR_MEM_POISON, read.line, read.id, read.accepted);
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && writes.size() == 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Writes fully received survive the reset, everything else is dropped
      collect_write();
      foreach (writes[i]) apply_write(writes[i]);
      writes.delete();
      aw_q.delete();
      w_q.delete();
      reads.delete();
      for (int i = 0; i < NUM_IDS; i++) id_busy[i] = 0;
      reads_in_flight = 0;
      ar_presented = 0;
      ar_ready_o <= 1'b0;
      r_valid_o  <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o  <= 1'b0;
      b_valid_o  <= 1'b0;
    end else begin
      // B first, so a read taken in the cycle of its B sees the write
      if (b_valid_o && b_ready_i) begin
        if (writes[0].resp_error) ref_model.on_write_error(writes[0].line);
        apply_write(writes.pop_front());
      end

      // Read address
      if (ar_valid_i && !ar_presented) begin
        ar_presented = 1;
        if (!ar_first_valid.exists(line_of(ar_i.addr))) ar_first_valid[line_of(ar_i.addr)] = cycle;
      end
      if (ar_valid_i && ar_ready_o) begin
        read_t read;
        ar_presented = 0;
        check_burst("AR", ar_i);
        if (id_busy[ar_i.id])
          fail($sformatf("ARID %0d reissued while its read is outstanding", ar_i.id));
        id_busy[ar_i.id] = 1;
        read.id = ar_i.id;
        read.line = line_of(ar_i.addr);
        read.data = mem_read_data(read.line);
        read.poison = mem_read_poison(read.line);
        read.resp_error = '0;
        if (inject_rresp.exists(
                read.line
            ) || inject_rresp_beats.exists(
                read.line
            ) || chance(
                rresp_error_pct
            )) begin
          read.resp_error = inject_rresp_beats.exists(read.line) ? inject_rresp_beats[read.line] :
              '1;
          read.data = random_line();
          ref_model.note_injection(read.line, '1, 1);
          inject_rresp.delete(read.line);
          inject_rresp_beats.delete(read.line);
          if (trace)
            note($sformatf("memory: RRESP error on ARID %0d line 0x%0h", read.id, read.line));
        end else if (inject_poison.exists(read.line) || chance(rpoison_pct)) begin
          line_poison_t words;
          words = inject_poison.exists(read.line) ? inject_poison[read.line] :
              line_poison_t'(1 << urange(0, LINE_WORDS - 1));
          read.poison |= words;
          ref_model.note_injection(read.line, words, 0);
          inject_poison.delete(read.line);
          if (trace)
            note($sformatf("memory: RPOISON %b on ARID %0d line 0x%0h", words, read.id, read.line));
        end
        read.accepted = cycle;
        read.due = cycle + read_latency + urange(0, read_jitter);
        read.beat = 0;
        reads.push_back(read);
        reads_accepted++;
        reads_in_flight++;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
        if (reads_in_flight == MEM_READS) ar_at_mem_reads++;
        if (mem_reads.exists(read.line)) mem_reads[read.line]++;
        else mem_reads[read.line] = 1;
      end

      // Read data, one beat a cycle; beats of different IDs interleave when allowed
      if (r_valid_o && r_ready_i) begin
        r_beats++;
        log_read_errors(reads[r_sel]);
        reads[r_sel].beat++;
        if (reads[r_sel].beat == BEATS) begin
          id_busy[reads[r_sel].id] = 0;
          reads_in_flight--;
          reads.delete(r_sel);
        end
      end
      if (r_valid_o && !r_ready_i) begin
        r_valid_o <= 1'b1;
      end else if (!stall(r_gap_pct, r_gap_run, r_burst)) begin
        int pick;
        int count;
        pick  = -1;
        count = 0;
        foreach (reads[i]) begin
          if (!interleave && reads[i].beat != 0) begin
            pick = i;
            break;
          end
        end
        if (pick < 0) begin
          foreach (reads[i]) begin
            if (reads[i].due <= cycle) begin
              count++;
              if (pick < 0 || (reorder && urange(1, count) == 1)) pick = i;
              if (!reorder) break;
            end
          end
        end
        r_valid_o <= pick >= 0;
        if (pick >= 0) begin
          r_sel = pick;
          r_o.id <= reads[pick].id;
          r_o.data <= reads[pick].data[DATA_W*reads[pick].beat+:DATA_W];
          r_o.resp <= reads[pick].resp_error[reads[pick].beat] ? RESP_SLVERR : AXI_RESP_OKAY;
          r_o.last <= reads[pick].beat == BEATS - 1;
          r_o.poison <= reads[pick].poison[POISON_W*reads[pick].beat+:POISON_W];
        end
      end else begin
        r_valid_o <= 1'b0;
      end

      // Write address and data
      if (aw_valid_i && aw_ready_o) begin
        check_burst("AW", aw_i);
        if (aw_i.id != AXI_WRITE_ID)
          fail($sformatf("AWID %0d, expected %0d", aw_i.id, AXI_WRITE_ID));
        aw_q.push_back(aw_i);
      end
      if (w_valid_i && w_ready_o) begin
        w_beat_t beat;
        beat.data   = w_i.data;
        beat.strb   = w_i.strb;
        beat.last   = w_i.last;
        beat.poison = w_i.poison;
        w_q.push_back(beat);
      end
      collect_write();

      // Write response in AW order after the write latency
      if (b_valid_o && !b_ready_i) begin
        b_valid_o <= 1'b1;
      end else if (writes.size() != 0 && writes[0].due <= cycle && !stall(
              b_gap_pct, b_gap_run, b_burst
          )) begin
        b_valid_o <= 1'b1;
        b_o.id <= AXI_WRITE_ID;
        b_o.resp <= writes[0].resp_error ? RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        b_valid_o <= 1'b0;
      end

      ar_ready_o <= next_ready(ar_ready_pct, ar_low_run, ar_burst);
      aw_ready_o <= next_ready(aw_ready_pct, aw_low_run, aw_burst);
      w_ready_o  <= next_ready(w_ready_pct, w_low_run, w_burst);
    end
  end

endmodule
