// AXI5 memory model for the memory interface testbench

module cha_mem_if_tb_axi_mem
  import cha_pkg::*;
  import cha_mem_if_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Behaviour knobs
  input int unsigned ready_percent_i,
  input int unsigned r_valid_percent_i,
  input int unsigned latency_min_i,
  input int unsigned latency_max_i,
  input int unsigned rresp_error_permille_i,
  input int unsigned bresp_error_permille_i,

  // Subordinate channels
  input  logic        axi_ar_valid_i,
  output logic        axi_ar_ready_o,
  input  cha_axi_ax_t axi_ar_i,
  output logic        axi_r_valid_o,
  input  logic        axi_r_ready_i,
  output cha_axi_r_t  axi_r_o,
  input  logic        axi_aw_valid_i,
  output logic        axi_aw_ready_o,
  input  cha_axi_ax_t axi_aw_i,
  input  logic        axi_w_valid_i,
  output logic        axi_w_ready_o,
  input  cha_axi_w_t  axi_w_i,
  output logic        axi_b_valid_o,
  input  logic        axi_b_ready_i,
  output cha_axi_b_t  axi_b_o
);

  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    cha_line_t           line;
    int unsigned         beat;
    longint unsigned     due;
    logic [BEATS-1:0]    error;
  } read_t;

  typedef struct {
    cha_line_t       line;
    tb_line_data_t   data;
    tb_line_bytes_t  strb;
    tb_line_poison_t poison;
    longint unsigned due;
    bit              error;
  } write_t;

  tb_line_data_t   data_mem        [cha_line_t];
  tb_line_poison_t poison_mem      [cha_line_t];
  read_t           reads           [         $];
  cha_line_t       aw_lines        [         $];
  write_t          w_bursts        [         $];
  write_t          b_queue         [         $];
  write_t          w_current;
  int unsigned     w_beat;
  int              r_current;
  longint unsigned cycle;
  longint unsigned last_b_due;
  int unsigned     protocol_errors;

  function automatic longint unsigned pick_latency();
    return longint'(latency_min_i + $urandom_range(latency_max_i - latency_min_i, 0));
  endfunction

  function automatic tb_line_data_t read_data(cha_line_t line);
    return data_mem.exists(line) ? data_mem[line] : initial_data(line);
  endfunction

  function automatic tb_line_poison_t read_poison(cha_line_t line);
    return poison_mem.exists(line) ? poison_mem[line] : initial_poison(line);
  endfunction

  // Report a broken AXI rule
  function automatic void protocol_error(string message);
    protocol_errors++;
    $error("axi memory: %s", message);
  endfunction

  // Check burst shape
  function automatic void check_burst(cha_axi_ax_t ax, string channel);
    if ((ax.len != AXI_LINE_LEN) || (ax.size != AXI_BEAT_SIZE) || (ax.burst != AXI_BURST_INCR) ||
        (ax.addr[OFFSET_W-1:0] != '0)) begin
      protocol_error($sformatf(
                     "%s burst not one aligned line: addr %h len %0d size %0d burst %0d",
                     channel,
                     ax.addr,
                     ax.len,
                     ax.size,
                     ax.burst
                     ));
    end
  endfunction

  // Write a burst into memory
  function automatic void apply_write(write_t write);
    tb_line_data_t   data;
    tb_line_poison_t poison;
    data   = read_data(write.line);
    poison = read_poison(write.line);
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      data[beat]   = apply_bytes(data[beat], write.data[beat], write.strb[beat]);
      poison[beat] = apply_poison(poison[beat], write.poison[beat], write.strb[beat]);
    end
    data_mem[write.line]   = data;
    poison_mem[write.line] = poison;
  endfunction

  // Payloads must hold while valid waits
  cha_axi_ax_t ar_last;
  cha_axi_ax_t aw_last;
  cha_axi_w_t  w_last;
  bit          ar_waiting;
  bit          aw_waiting;
  bit          w_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aw_lines.delete();
      w_bursts.delete();
      b_queue.delete();
      w_beat = 0;
      r_current = -1;
      cycle = 0;
      last_b_due = 0;
      protocol_errors = 0;
      ar_waiting = 0;
      aw_waiting = 0;
      w_waiting = 0;
      axi_ar_ready_o <= 1'b0;
      axi_aw_ready_o <= 1'b0;
      axi_w_ready_o <= 1'b0;
      axi_r_valid_o <= 1'b0;
      axi_b_valid_o <= 1'b0;
      axi_r_o <= '0;
      axi_b_o <= '0;
    end else begin
      bit ar_fire;
      bit r_fire;
      bit aw_fire;
      bit w_fire;
      bit b_fire;

      cycle++;
      ar_fire = axi_ar_valid_i && axi_ar_ready_o;
      r_fire  = axi_r_valid_o && axi_r_ready_i;
      aw_fire = axi_aw_valid_i && axi_aw_ready_o;
      w_fire  = axi_w_valid_i && axi_w_ready_o;
      b_fire  = axi_b_valid_o && axi_b_ready_i;

      // Check that waiting requests hold
      if (ar_waiting && (!axi_ar_valid_i || (axi_ar_i != ar_last)))
        protocol_error("AR dropped or changed");
      if (aw_waiting && (!axi_aw_valid_i || (axi_aw_i != aw_last)))
        protocol_error("AW dropped or changed");
      if (w_waiting && (!axi_w_valid_i || (axi_w_i != w_last)))
        protocol_error("W dropped or changed");
      ar_waiting = axi_ar_valid_i && !axi_ar_ready_o;
      aw_waiting = axi_aw_valid_i && !axi_aw_ready_o;
      w_waiting = axi_w_valid_i && !axi_w_ready_o;
      ar_last = axi_ar_i;
      aw_last = axi_aw_i;
      w_last = axi_w_i;

      // Take a read request
      if (ar_fire) begin
        read_t read;
        check_burst(axi_ar_i, "AR");
        read.id = axi_ar_i.id;
        read.line = axi_ar_i.addr[ADDR_W-1:OFFSET_W];
        read.beat = 0;
        read.due = cycle + pick_latency();
        read.error = '0;
        if ($urandom_range(999, 0) < rresp_error_permille_i) begin
          while (read.error == '0) read.error = BEATS'($urandom());
        end
        reads.push_back(read);
      end

      // Retire the beat taken
      if (r_fire) begin
        reads[r_current].beat++;
        if (reads[r_current].beat == BEATS) reads.delete(r_current);
        r_current = -1;
      end

      // Collect write address and data
      if (aw_fire) begin
        check_burst(axi_aw_i, "AW");
        aw_lines.push_back(axi_aw_i.addr[ADDR_W-1:OFFSET_W]);
      end
      if (w_fire) begin
        w_current.data[w_beat]   = axi_w_i.data;
        w_current.strb[w_beat]   = axi_w_i.strb;
        w_current.poison[w_beat] = axi_w_i.poison;
        if (axi_w_i.last != (w_beat == BEATS - 1)) protocol_error("WLAST on the wrong beat");
        if (w_beat == BEATS - 1) begin
          w_bursts.push_back(w_current);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Pair bursts with addresses in order
      while ((aw_lines.size() != 0) && (w_bursts.size() != 0)) begin
        write_t write;
        write = w_bursts.pop_front();
        write.line = aw_lines.pop_front();
        write.due = cycle + pick_latency();
        if (write.due <= last_b_due) write.due = last_b_due + 1;
        last_b_due  = write.due;
        write.error = ($urandom_range(999, 0) < bresp_error_permille_i);
        b_queue.push_back(write);
      end

      // Memory takes the write when it answers
      if (b_fire) begin
        apply_write(b_queue.pop_front());
      end

      // Drive ready
      axi_ar_ready_o <= ($urandom_range(99, 0) < ready_percent_i);
      axi_aw_ready_o <= ($urandom_range(99, 0) < ready_percent_i);
      axi_w_ready_o  <= ($urandom_range(99, 0) < ready_percent_i);

      // Send the next R beat from any read that is due
      if (!axi_r_valid_o || r_fire) begin
        int due_reads[$];
        due_reads = {};
        for (int index = 0; index < reads.size(); index++) begin
          bit older_same_id;
          older_same_id = 0;
          for (int older = 0; older < index; older++) begin
            if (reads[older].id == reads[index].id) older_same_id = 1;
          end
          if ((reads[index].due <= cycle) && !older_same_id) due_reads.push_back(index);
        end
        if ((due_reads.size() != 0) && ($urandom_range(99, 0) < r_valid_percent_i)) begin
          cha_axi_r_t beat;
          read_t      read;
          r_current = due_reads[$urandom_range(due_reads.size()-1, 0)];
          read = reads[r_current];
          beat.id = read.id;
          beat.last = (read.beat == BEATS - 1);
          if (read.error[read.beat]) begin
            beat.data   = {8{$urandom()}};
            beat.resp   = RESP_SLVERR;
            beat.poison = '0;
          end else begin
            tb_line_data_t   line_data;
            tb_line_poison_t line_poison;
            line_data   = read_data(read.line);
            line_poison = read_poison(read.line);
            beat.data   = line_data[read.beat];
            beat.resp   = AXI_RESP_OKAY;
            beat.poison = line_poison[read.beat];
          end
          axi_r_valid_o <= 1'b1;
          axi_r_o <= beat;
        end else begin
          axi_r_valid_o <= 1'b0;
        end
      end

      // Answer the oldest write once due
      if (!axi_b_valid_o || b_fire) begin
        if ((b_queue.size() != 0) && (b_queue[0].due <= cycle)) begin
          axi_b_valid_o <= 1'b1;
          axi_b_o.id <= AXI_WRITE_ID;
          axi_b_o.resp <= b_queue[0].error ? RESP_SLVERR : AXI_RESP_OKAY;
        end else begin
          axi_b_valid_o <= 1'b0;
        end
      end
    end
  end

endmodule
