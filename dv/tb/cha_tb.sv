// Cartmel-HA top-level testbench

module cha_tb;

  import cha_pkg::*;
  import cha_tb_pkg::*;

  localparam real CLK_PERIOD_NS = 3.0;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned IDLE_LIMIT = 20000;
  localparam int unsigned STOP_AFTER_ERROR = 50;
  localparam int unsigned MEMORY_QUIET = 200;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h43480001;
  localparam logic [APB_DATA_W-1:0] IRQ_ERROR_LOGGED = 32'h1 << 16;
  localparam logic [APB_DATA_W-1:0] IRQ_MEMORY_ERROR = 32'h1 << 18;
  localparam real INGRESS_TARGET = 1.0;
  localparam real R_BUSY_TARGET = 0.90;
  localparam int unsigned MISS_TO_AR_TARGET = 8;
  localparam int unsigned PORT_FOLD_BITS = 2048;

  // Clock, reset and strap
  logic clk;
  logic rst_n;
  logic [INSTANCE_W-1:0] instance_id_strap;

  // Host port
  logic host_req_valid;
  logic host_req_ready;
  cha_req_t host_req;
  logic host_snp_valid;
  logic host_snp_ready;
  cha_snp_t host_snp;
  logic host_rsp_in_valid;
  logic host_rsp_in_ready;
  cha_rsp_t host_rsp_in;
  logic host_rsp_out_valid;
  logic host_rsp_out_ready;
  cha_rsp_t host_rsp_out;
  logic host_dat_in_valid;
  logic host_dat_in_ready;
  cha_dat_t host_dat_in;
  logic host_dat_out_valid;
  logic host_dat_out_ready;
  cha_dat_t host_dat_out;

  // Region ports, packed toward the home
  logic [NUM_REGIONS-1:0] region_req_valid;
  cha_req_t [NUM_REGIONS-1:0] region_req;
  logic [NUM_REGIONS-1:0] region_credit;
  logic [NUM_REGIONS-1:0][EPOCH_W-1:0] region_epoch;
  logic [NUM_REGIONS-1:0] region_snp_valid;
  logic [NUM_REGIONS-1:0] region_snp_ready;
  cha_snp_t [NUM_REGIONS-1:0] region_snp;
  logic [NUM_REGIONS-1:0] region_rsp_in_valid;
  logic [NUM_REGIONS-1:0] region_rsp_in_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_in;
  logic [NUM_REGIONS-1:0] region_rsp_out_valid;
  logic [NUM_REGIONS-1:0] region_rsp_out_ready;
  cha_rsp_t [NUM_REGIONS-1:0] region_rsp_out;
  logic [NUM_REGIONS-1:0] region_dat_in_valid;
  logic [NUM_REGIONS-1:0] region_dat_in_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_in;
  logic [NUM_REGIONS-1:0] region_dat_out_valid;
  logic [NUM_REGIONS-1:0] region_dat_out_ready;
  cha_dat_t [NUM_REGIONS-1:0] region_dat_out;

  // Region model outputs, one element per model
  logic model_req_valid[NUM_REGIONS];
  cha_req_t model_req[NUM_REGIONS];
  logic model_snp_ready[NUM_REGIONS];
  logic model_rsp_in_valid[NUM_REGIONS];
  cha_rsp_t model_rsp_in[NUM_REGIONS];
  logic model_rsp_out_ready[NUM_REGIONS];
  logic model_dat_in_valid[NUM_REGIONS];
  cha_dat_t model_dat_in[NUM_REGIONS];
  logic model_dat_out_ready[NUM_REGIONS];

  // AXI5
  logic axi_ar_valid;
  logic axi_ar_ready;
  cha_axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  cha_axi_r_t axi_r;
  logic axi_aw_valid;
  logic axi_aw_ready;
  cha_axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  cha_axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  cha_axi_b_t axi_b;

  // APB4
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Test control
  string test_name;
  int unsigned seed;
  longint unsigned next_fresh_index;
  bit test_done;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_req_valid[r] = model_req_valid[r];
      region_req[r] = model_req[r];
      region_snp_ready[r] = model_snp_ready[r];
      region_rsp_in_valid[r] = model_rsp_in_valid[r];
      region_rsp_in[r] = model_rsp_in[r];
      region_rsp_out_ready[r] = model_rsp_out_ready[r];
      region_dat_in_valid[r] = model_dat_in_valid[r];
      region_dat_in[r] = model_dat_in[r];
      region_dat_out_ready[r] = model_dat_out_ready[r];
    end
  end

  // Shared transaction IDs. The requests of a port whose bit is set in share_txn_ports reach
  // the home with the one ID shared_txn_id, which the Request section allows. Each answer gets
  // its own request's ID back on the way out, so the models and the reference model see unique
  // IDs. It goes to the oldest shared request of its port whose opcode it can answer, so a test
  // must keep at most one shared request of each answer kind (data, data request, completion)
  // open on a port at a time.
  localparam int unsigned SHARE_SLOTS = 8;

  typedef struct packed {
    logic valid;
    logic [TXN_ID_W-1:0] txn_id;
    cha_opcode_e opcode;
  } shared_request_t;

  logic [NUM_PORTS-1:0] share_txn_ports = '0;
  logic [TXN_ID_W-1:0] shared_txn_id = '0;
  shared_request_t shared_requests[NUM_PORTS][SHARE_SLOTS];
  cha_req_t home_host_req;
  cha_rsp_t home_host_rsp_out;
  cha_dat_t home_host_dat_out;
  cha_req_t [NUM_REGIONS-1:0] home_region_req;
  cha_rsp_t [NUM_REGIONS-1:0] home_region_rsp_out;
  cha_dat_t [NUM_REGIONS-1:0] home_region_dat_out;
  int shared_rsp_slot[NUM_PORTS];
  int shared_dat_slot[NUM_PORTS];

  // Slot of the shared request that an answer belongs to, -1 for an answer of a request of its own
  function automatic int shared_slot(int unsigned port, logic [TXN_ID_W-1:0] txn_id, bit is_data,
                                     cha_rsp_op_e rsp_opcode);
    for (int i = 0; i < SHARE_SLOTS; i++) begin
      if (shared_requests[port][i].valid && txn_id == shared_txn_id) begin
        case (shared_requests[port][i].opcode)
          OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_OWN: if (is_data) return i;
          OP_CLEAN_UNIQUE: if (is_data || rsp_opcode == RSP_COMP) return i;
          OP_WRITEBACK: if (!is_data) return i;
          OP_WRITE_PARTIAL: if (!is_data) return i;
          OP_EVICT: if (!is_data && rsp_opcode == RSP_COMP) return i;
          default: ;
        endcase
      end
    end
    return -1;
  endfunction

  always_comb begin
    home_host_req = host_req;
    if (share_txn_ports[HOST_PORT]) home_host_req.txn_id = shared_txn_id;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      home_region_req[r] = region_req[r];
      if (share_txn_ports[r]) home_region_req[r].txn_id = shared_txn_id;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      cha_rsp_t rsp;
      cha_dat_t dat;
      rsp = (p == HOST_PORT) ? home_host_rsp_out : home_region_rsp_out[p];
      dat = (p == HOST_PORT) ? home_host_dat_out : home_region_dat_out[p];
      shared_rsp_slot[p] = shared_slot(p, rsp.txn_id, 0, rsp.opcode);
      shared_dat_slot[p] = shared_slot(p, dat.txn_id, 1, RSP_NONE);
      if (shared_rsp_slot[p] >= 0) rsp.txn_id = shared_requests[p][shared_rsp_slot[p]].txn_id;
      if (shared_dat_slot[p] >= 0) dat.txn_id = shared_requests[p][shared_dat_slot[p]].txn_id;
      if (p == HOST_PORT) begin
        host_rsp_out = rsp;
        host_dat_out = dat;
      end else begin
        region_rsp_out[p] = rsp;
        region_dat_out[p] = dat;
      end
    end
  end

  // Follow the shared requests: free a slot at its answer, the second beat for data, and
  // append each request taken from a shared port in arrival order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < SHARE_SLOTS; i++) shared_requests[p][i] <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        shared_request_t kept[SHARE_SLOTS];
        logic rsp_fire;
        logic dat_last_fire;
        logic req_taken;
        int count;
        rsp_fire = (p == HOST_PORT) ? host_rsp_out_valid && host_rsp_out_ready
                                    : region_rsp_out_valid[p] && region_rsp_out_ready[p];
        dat_last_fire = (p == HOST_PORT)
                        ? host_dat_out_valid && host_dat_out_ready && host_dat_out.beat == 1'b1
                        : region_dat_out_valid[p] && region_dat_out_ready[p]
                          && region_dat_out[p].beat == 1'b1;
        req_taken = (p == HOST_PORT) ? host_req_valid && host_req_ready : region_req_valid[p];
        count = 0;
        for (int i = 0; i < SHARE_SLOTS; i++) kept[i] = '0;
        for (int i = 0; i < SHARE_SLOTS; i++) begin
          if (shared_requests[p][i].valid && !(rsp_fire && i == shared_rsp_slot[p])
              && !(dat_last_fire && i == shared_dat_slot[p])) begin
            kept[count] = shared_requests[p][i];
            count++;
          end
        end
        if (req_taken && share_txn_ports[p]) begin
          if (count == SHARE_SLOTS)
            fail($sformatf("port %0d: shared transaction IDs full (testbench)", p));
          else
            kept[count] = '{
                valid: 1'b1,
                txn_id: (p == HOST_PORT) ? host_req.txn_id : region_req[p].txn_id,
                opcode: (p == HOST_PORT) ? host_req.opcode : region_req[p].opcode
            };
        end
        for (int i = 0; i < SHARE_SLOTS; i++) shared_requests[p][i] <= kept[i];
      end
    end
  end

  // Home agent
  cha_top u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .instance_id_i         (instance_id_strap),
      .host_req_valid_i      (host_req_valid),
      .host_req_ready_o      (host_req_ready),
      .host_req_i            (home_host_req),
      .host_snp_valid_o      (host_snp_valid),
      .host_snp_ready_i      (host_snp_ready),
      .host_snp_o            (host_snp),
      .host_rsp_in_valid_i   (host_rsp_in_valid),
      .host_rsp_in_ready_o   (host_rsp_in_ready),
      .host_rsp_in_i         (host_rsp_in),
      .host_rsp_out_valid_o  (host_rsp_out_valid),
      .host_rsp_out_ready_i  (host_rsp_out_ready),
      .host_rsp_out_o        (home_host_rsp_out),
      .host_dat_in_valid_i   (host_dat_in_valid),
      .host_dat_in_ready_o   (host_dat_in_ready),
      .host_dat_in_i         (host_dat_in),
      .host_dat_out_valid_o  (host_dat_out_valid),
      .host_dat_out_ready_i  (host_dat_out_ready),
      .host_dat_out_o        (home_host_dat_out),
      .region_req_valid_i    (region_req_valid),
      .region_req_i          (home_region_req),
      .region_credit_o       (region_credit),
      .region_epoch_o        (region_epoch),
      .region_snp_valid_o    (region_snp_valid),
      .region_snp_ready_i    (region_snp_ready),
      .region_snp_o          (region_snp),
      .region_rsp_in_valid_i (region_rsp_in_valid),
      .region_rsp_in_ready_o (region_rsp_in_ready),
      .region_rsp_in_i       (region_rsp_in),
      .region_rsp_out_valid_o(region_rsp_out_valid),
      .region_rsp_out_ready_i(region_rsp_out_ready),
      .region_rsp_out_o      (home_region_rsp_out),
      .region_dat_in_valid_i (region_dat_in_valid),
      .region_dat_in_ready_o (region_dat_in_ready),
      .region_dat_in_i       (region_dat_in),
      .region_dat_out_valid_o(region_dat_out_valid),
      .region_dat_out_ready_i(region_dat_out_ready),
      .region_dat_out_o      (home_region_dat_out),
      .axi_ar_valid_o        (axi_ar_valid),
      .axi_ar_ready_i        (axi_ar_ready),
      .axi_ar_o              (axi_ar),
      .axi_r_valid_i         (axi_r_valid),
      .axi_r_ready_o         (axi_r_ready),
      .axi_r_i               (axi_r),
      .axi_aw_valid_o        (axi_aw_valid),
      .axi_aw_ready_i        (axi_aw_ready),
      .axi_aw_o              (axi_aw),
      .axi_w_valid_o         (axi_w_valid),
      .axi_w_ready_i         (axi_w_ready),
      .axi_w_o               (axi_w),
      .axi_b_valid_i         (axi_b_valid),
      .axi_b_ready_o         (axi_b_ready),
      .axi_b_i               (axi_b),
      .apb_psel_i            (apb_psel),
      .apb_penable_i         (apb_penable),
      .apb_pwrite_i          (apb_pwrite),
      .apb_paddr_i           (apb_paddr),
      .apb_pwdata_i          (apb_pwdata),
      .apb_pstrb_i           (apb_pstrb),
      .apb_pprot_i           (apb_pprot),
      .apb_prdata_o          (apb_prdata),
      .apb_pready_o          (apb_pready),
      .apb_pslverr_o         (apb_pslverr),
      .irq_o                 (irq)
  );

  // Neighbours
  cha_tb_host u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_o    (host_req_valid),
      .req_ready_i    (host_req_ready),
      .req_o          (host_req),
      .snp_valid_i    (host_snp_valid),
      .snp_ready_o    (host_snp_ready),
      .snp_i          (host_snp),
      .rsp_in_valid_o (host_rsp_in_valid),
      .rsp_in_ready_i (host_rsp_in_ready),
      .rsp_in_o       (host_rsp_in),
      .rsp_out_valid_i(host_rsp_out_valid),
      .rsp_out_ready_o(host_rsp_out_ready),
      .rsp_out_i      (host_rsp_out),
      .dat_in_valid_o (host_dat_in_valid),
      .dat_in_ready_i (host_dat_in_ready),
      .dat_in_o       (host_dat_in),
      .dat_out_valid_i(host_dat_out_valid),
      .dat_out_ready_o(host_dat_out_ready),
      .dat_out_i      (host_dat_out)
  );

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    cha_tb_region #(
        .REGION(r)
    ) u_region (
        .clk            (clk),
        .rst_n          (rst_n),
        .req_valid_o    (model_req_valid[r]),
        .req_o          (model_req[r]),
        .credit_i       (region_credit[r]),
        .epoch_i        (region_epoch[r]),
        .snp_valid_i    (region_snp_valid[r]),
        .snp_ready_o    (model_snp_ready[r]),
        .snp_i          (region_snp[r]),
        .rsp_in_valid_o (model_rsp_in_valid[r]),
        .rsp_in_ready_i (region_rsp_in_ready[r]),
        .rsp_in_o       (model_rsp_in[r]),
        .rsp_out_valid_i(region_rsp_out_valid[r]),
        .rsp_out_ready_o(model_rsp_out_ready[r]),
        .rsp_out_i      (region_rsp_out[r]),
        .dat_in_valid_o (model_dat_in_valid[r]),
        .dat_in_ready_i (region_dat_in_ready[r]),
        .dat_in_o       (model_dat_in[r]),
        .dat_out_valid_i(region_dat_out_valid[r]),
        .dat_out_ready_o(model_dat_out_ready[r]),
        .dat_out_i      (region_dat_out[r])
    );
  end

  cha_tb_memory u_memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .ar_valid_i(axi_ar_valid),
      .ar_ready_o(axi_ar_ready),
      .ar_i      (axi_ar),
      .r_valid_o (axi_r_valid),
      .r_ready_i (axi_r_ready),
      .r_o       (axi_r),
      .aw_valid_i(axi_aw_valid),
      .aw_ready_o(axi_aw_ready),
      .aw_i      (axi_aw),
      .w_valid_i (axi_w_valid),
      .w_ready_o (axi_w_ready),
      .w_i       (axi_w),
      .b_valid_o (axi_b_valid),
      .b_ready_i (axi_b_ready),
      .b_o       (axi_b)
  );

  cha_tb_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .pstrb_o  (apb_pstrb),
      .pprot_o  (apb_pprot),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  cha_tb_monitor u_monitor (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_req_valid      (host_req_valid),
      .host_req_ready      (host_req_ready),
      .host_req            (host_req),
      .host_snp_valid      (host_snp_valid),
      .host_snp_ready      (host_snp_ready),
      .host_snp            (host_snp),
      .host_rsp_in_valid   (host_rsp_in_valid),
      .host_rsp_in_ready   (host_rsp_in_ready),
      .host_rsp_in         (host_rsp_in),
      .host_rsp_out_valid  (host_rsp_out_valid),
      .host_rsp_out_ready  (host_rsp_out_ready),
      .host_rsp_out        (host_rsp_out),
      .host_dat_in_valid   (host_dat_in_valid),
      .host_dat_in_ready   (host_dat_in_ready),
      .host_dat_in         (host_dat_in),
      .host_dat_out_valid  (host_dat_out_valid),
      .host_dat_out_ready  (host_dat_out_ready),
      .host_dat_out        (host_dat_out),
      .region_req_valid    (region_req_valid),
      .region_req          (region_req),
      .region_credit       (region_credit),
      .region_epoch        (region_epoch),
      .region_snp_valid    (region_snp_valid),
      .region_snp_ready    (region_snp_ready),
      .region_snp          (region_snp),
      .region_rsp_in_valid (region_rsp_in_valid),
      .region_rsp_in_ready (region_rsp_in_ready),
      .region_rsp_in       (region_rsp_in),
      .region_rsp_out_valid(region_rsp_out_valid),
      .region_rsp_out_ready(region_rsp_out_ready),
      .region_rsp_out      (region_rsp_out),
      .region_dat_in_valid (region_dat_in_valid),
      .region_dat_in_ready (region_dat_in_ready),
      .region_dat_in       (region_dat_in),
      .region_dat_out_valid(region_dat_out_valid),
      .region_dat_out_ready(region_dat_out_ready),
      .region_dat_out      (region_dat_out),
      .axi_ar_valid        (axi_ar_valid),
      .axi_ar              (axi_ar),
      .axi_ar_ready        (axi_ar_ready),
      .axi_r_valid         (axi_r_valid),
      .axi_r_ready         (axi_r_ready),
      .axi_aw_valid        (axi_aw_valid),
      .axi_w_valid         (axi_w_valid),
      .axi_b_ready         (axi_b_ready)
  );

  // Clock and cycle count; the count moves on the falling edge so every rising edge sees one value
  initial clk = 1'b0;
  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;
  always @(negedge clk) cycle++;

  // Nothing may leave the home while it is in reset
  always @(posedge clk) begin
    if (!rst_n && !test_done && cycle > 2) begin
      if ((host_req_ready || host_snp_valid || host_rsp_out_valid || host_dat_out_valid ||
           (|region_credit) || (|region_snp_valid) || (|region_rsp_out_valid) ||
           (|region_dat_out_valid) || axi_ar_valid || axi_aw_valid || axi_w_valid) !== 1'b0)
        fail("a port is open while rst_n is low");
    end
  end

  // Random start: report the outputs before the first clock edge and at the end of the first reset
  function automatic void report_start_state(int unsigned start_state, string when, bit check);
    logic [PORT_FOLD_BITS-1:0] ports[$];
    logic [31:0] signature;
    int unsigned unknown;
    ports = '{
        host_req_ready,
        host_snp_valid,
        host_snp,
        host_rsp_in_ready,
        host_rsp_out_valid,
        host_rsp_out,
        host_dat_in_ready,
        host_dat_out_valid,
        host_dat_out,
        region_credit,
        region_epoch,
        region_snp_valid,
        region_snp,
        region_rsp_in_ready,
        region_rsp_out_valid,
        region_rsp_out,
        region_dat_in_ready,
        region_dat_out_valid,
        region_dat_out,
        axi_ar_valid,
        axi_ar,
        axi_r_ready,
        axi_aw_valid,
        axi_aw,
        axi_w_valid,
        axi_w,
        axi_b_ready,
        apb_prdata,
        apb_pready,
        apb_pslverr,
        irq
    };
    if ($bits(region_dat_out) > PORT_FOLD_BITS)
      fail("start state report: PORT_FOLD_BITS too small");
    signature = '0;
    unknown   = 0;
    foreach (ports[i]) begin
      unknown += $countbits(ports[i], 1'bx, 1'bz);
      for (int word = 0; word < PORT_FOLD_BITS / 32; word++) begin
        signature = {signature[30:0], signature[31]} ^ ports[i][word*32+:32];
      end
    end
    $display("START state %0d: outputs %s fold to %h, %0d bits unknown", start_state, when,
             signature, unknown);

    // An unknown output means the design did not start in two states
    if (check && unknown != 0)
      fail($sformatf("random start %0d: %0d output bits unknown %s", start_state, unknown, when));
  endfunction

  initial begin
    int unsigned start_state;
    if ($value$plusargs("start_state=%d", start_state)) begin
      #(CLK_PERIOD_NS / 4.0);
      report_start_state(start_state, "before the first clock edge", 1);
      @(posedge rst_n);
      report_start_state(start_state, "at the end of the first reset", 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic tick(int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  function automatic cha_line_t fresh_line();
    next_fresh_index++;
    return line_at(next_fresh_index);
  endfunction

  function automatic line_list_t make_pool(int unsigned count, longint unsigned base_index,
                                           int unsigned span);
    bit used[longint unsigned];
    longint unsigned index;
    line_list_t pool;
    while (pool.size() < count) begin
      index = base_index + urange(0, span - 1);
      if (used.exists(index)) continue;
      used[index] = 1;
      pool.push_back(line_at(index));
    end
    return pool;
  endfunction

  // Reset the home and its neighbours together
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1;
    repeat (cycles) @(negedge clk);
    ref_model.clear();
    ref_model.sync_shadow_to_memory();
    for (int r = 0; r < NUM_REGIONS; r++) begin
      u_monitor.set_region_active(r, 0);
      region_epoch_expected[r] = 0;
      region_live[r] = 0;
      quiesce_commanded[r] = 0;
      isolation_stepped[r] = 0;
    end
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic wait_filter_clear();
    tick(SF_SETS + 4);
  endtask

  task automatic start();
    apply_reset(10);
    wait_filter_clear();
  endtask

  function automatic bit all_idle();
    string what;
    if (!host.idle()) return 0;
    for (int r = 0; r < NUM_REGIONS; r++) if (!region[r].idle()) return 0;
    return ref_model.open_items(what) == 0;
  endfunction

  task automatic wait_idle(string label, int unsigned limit = IDLE_LIMIT);
    int unsigned waited;
    string what;
    int unsigned open;
    waited = 0;
    while (!all_idle() && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    if (!all_idle() && error_count == 0) begin
      open = ref_model.open_items(what);
      fail($sformatf(
           "hang at %s: not idle after %0d cycles; host outstanding %0d, %0d items open at the ports (%s)",
           label,
           limit,
           host.outstanding,
           open,
           what
           ));
    end
  endtask

  task automatic host_do(cha_opcode_e opcode, cha_line_t line);
    string why;
    if (!host.issue(opcode, line, why))
      fail($sformatf(
           "test step: host %s line 0x%0h refused: %s (testbench)", opcode.name(), line, why));
  endtask

  task automatic region_do(int unsigned r, cha_opcode_e opcode, cha_line_t line);
    string why;
    if (!region[r].issue(opcode, line, why))
      fail(
          $sformatf(
          "test step: region %0d %s line 0x%0h refused: %s (testbench)", r, opcode.name(), line, why
          ));
  endtask

  task automatic wait_host_state(cha_line_t line, host_state_e state);
    int unsigned waited;
    waited = 0;
    while ((host.state_of(
        line
    ) != state || host.busy(
        line
    )) && waited < IDLE_LIMIT && error_count == 0) begin
      tick();
      waited++;
    end
    if (host.state_of(line) != state && error_count == 0)
      fail($sformatf("hang: host line 0x%0h not %s after %0d cycles", line, state.name(), waited));
  endtask

  task automatic wait_region_state(int unsigned r, cha_line_t line, region_line_state_e state);
    int unsigned waited;
    waited = 0;
    while ((region[r].state_of(
        line
    ) != state || region[r].busy(
        line
    )) && waited < IDLE_LIMIT && error_count == 0) begin
      tick();
      waited++;
    end
    if (region[r].state_of(line) != state && error_count == 0)
      fail($sformatf(
           "hang: region %0d line 0x%0h not %s after %0d cycles", r, line, state.name(), waited));
  endtask

  // Follow the epoch step of the isolation that ends a quiesce
  logic [EPOCH_W-1:0] epoch_seen[NUM_REGIONS];
  always @(posedge clk) begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (rst_n && quiesce_commanded[r] && !isolation_stepped[r] && region_epoch[r] != epoch_seen[r])
      begin
        region_epoch_expected[r] = (region_epoch_expected[r] + 1) % 4;
        isolation_stepped[r] = 1;
        region_live[r] = 0;
      end
      epoch_seen[r] = region_epoch[r];
    end
  end

  // A region isolated by a quiesce must have had its epoch moved on at the isolation
  task automatic check_isolation_step(int unsigned r);
    logic [APB_DATA_W-1:0] state;
    if (quiesce_commanded[r]) begin
      u_apb.read(u_apb.region_reg(r, 12'h000), state);
      if (state[1:0] == REGION_ISOLATED && !isolation_stepped[r])
        fail($sformatf("region %0d isolated by a quiesce with its epoch unchanged", r));
      if (state[1:0] == REGION_ISOLATED && state[5:4] != region_epoch_expected[r])
        fail($sformatf(
             "region %0d STATE 0x%0h before its enable, expected epoch %0d",
             r,
             state,
             region_epoch_expected[r]
             ));
    end
    quiesce_commanded[r] = 0;
    isolation_stepped[r] = 0;
  endtask

  // Window 0 over every line, window 1 off, then enable
  task automatic enable_region(int unsigned r);
    enable_region_window(r, '0, '1);
  endtask

  task automatic enable_region_window(int unsigned r, cha_line_t base, cha_line_t limit);
    u_apb.set_window(r, 0, 1, base, limit);
    u_apb.set_window(r, 1, 0, '0, '0);
    check_isolation_step(r);
    region_epoch_expected[r] = (region_epoch_expected[r] + 1) % 4;
    u_monitor.set_region_active(r, 1);
    u_apb.enable_region(r, region_epoch_expected[r]);
  endtask

  function automatic void quiet_knobs();
    host.random_on = 0;
    host.snp_ready_pct = 100;
    host.rsp_ready_pct = 100;
    host.dat_ready_pct = 100;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = 0;
      host.delay_max[k] = 0;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].random_on = 0;
      region[r].snp_ready_pct = 100;
      region[r].rsp_ready_pct = 100;
      region[r].dat_ready_pct = 100;
      for (int k = 0; k < NUM_KINDS; k++) begin
        region[r].delay_min[k] = 0;
        region[r].delay_max[k] = 0;
      end
    end
    u_memory.ar_ready_pct = 100;
    u_memory.aw_ready_pct = 100;
    u_memory.w_ready_pct = 100;
    u_memory.r_gap_pct = 0;
    u_memory.b_gap_pct = 0;
    u_memory.read_jitter = 0;
    u_memory.interleave = 0;
  endfunction

  // Random backpressure and answer delays on every channel
  function automatic void noisy_knobs();
    host.snp_ready_pct = 70;
    host.rsp_ready_pct = 70;
    host.dat_ready_pct = 70;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.delay_min[k] = 0;
      host.delay_max[k] = 12;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region[r].snp_ready_pct = 70;
      region[r].rsp_ready_pct = 70;
      region[r].dat_ready_pct = 70;
      for (int k = 0; k < NUM_KINDS; k++) begin
        region[r].delay_min[k] = 0;
        region[r].delay_max[k] = 12;
      end
    end
    u_memory.ar_ready_pct = 70;
    u_memory.aw_ready_pct = 70;
    u_memory.w_ready_pct = 70;
    u_memory.r_gap_pct = 20;
    u_memory.b_gap_pct = 20;
    u_memory.read_jitter = 40;
    u_memory.interleave = 1;
  endfunction

  // Posted writes leave the home some cycles after their data arrived, so wait for quiet
  task automatic wait_memory_quiet(string label);
    int unsigned waited;
    int unsigned quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < MEMORY_QUIET && waited < IDLE_LIMIT) begin
      tick();
      waited++;
      quiet = (u_memory.idle() && !axi_aw_valid && !axi_w_valid && !axi_ar_valid) ? quiet + 1 : 0;
    end
    if (quiet < MEMORY_QUIET) fail($sformatf("memory writes still pending after %s", label));
  endtask

  // Wait for region r to fail; the failed bit must be the only enabled interrupt
  task automatic watch_failure(int unsigned r, int unsigned limit,
                               output longint unsigned failed_at);
    int unsigned waited;
    waited = 0;
    failed_at = 0;
    while (irq !== 1'b1 && waited < limit && error_count == 0) begin
      tick();
      waited++;
    end
    if (irq !== 1'b1) begin
      fail($sformatf("region %0d did not fail within %0d cycles", r, limit));
      return;
    end
    failed_at = cycle;
    note($sformatf("region %0d failed: interrupt at cycle %0d", r, failed_at));
    ref_model.region_failed(r, failed_at - 3);
    u_monitor.set_region_active(r, 0);

    // Outputs of a failed region go idle within 2 cycles and stay idle
    tick(2);
    for (int i = 0; i < 50 && error_count == 0; i++) begin
      if (region_snp_valid[r] || region_rsp_out_valid[r] || region_dat_out_valid[r] ||
          region_credit[r])
        fail($sformatf(
             "region %0d output still active %0d cycles after it failed: snoop %0d response %0d data %0d credit %0d",
             r,
             i + 2,
             region_snp_valid[r],
             region_rsp_out_valid[r],
             region_dat_out_valid[r],
             region_credit[r]
             ));
      tick();
    end
  endtask

  // Check a line's poison bits in memory word by word
  function automatic void expect_memory_poison(cha_line_t line, line_poison_t want, string what);
    if (mem_read_poison(line) !== want)
      fail($sformatf(
           "%s: memory poison of line 0x%0h is %b, expected %b",
           what,
           line,
           mem_read_poison(
               line
           ),
           want
           ));
  endfunction

  // Give back every line, let memory settle, and compare it with the shadow
  task automatic flush_and_compare();
    string what;
    int unsigned mismatches;
    int unsigned held;
    host.random_on = 0;
    for (int r = 0; r < NUM_REGIONS; r++) region[r].random_on = 0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      host.set_hold(answer_kind_e'(k), 0);
      for (int r = 0; r < NUM_REGIONS; r++) region[r].set_hold(answer_kind_e'(k), 0);
    end
    wait_idle("the start of the flush");
    for (int round = 0; round < 16 && error_count == 0; round++) begin
      void'(host.flush());
      for (int r = 0; r < NUM_REGIONS; r++) void'(region[r].flush());
      wait_idle("the flush");
      held = host.held_lines();
      for (int r = 0; r < NUM_REGIONS; r++) held += region[r].held_lines();
      if (held == 0) break;
    end
    if (held != 0 && error_count == 0)
      fail($sformatf("%0d lines still held after the flush", held));
    wait_memory_quiet("the flush");
    mismatches = ref_model.compare_memory(what);
    if (mismatches != 0)
      fail($sformatf(
           "memory differs from the shadow after the flush in %0d words, first %s", mismatches, what
           ));
    note($sformatf(
         "flush done: %0d requests, %0d grants and %0d bytes checked, %0d shadow writes",
         ref_model.requests,
         ref_model.grants_checked,
         ref_model.bytes_checked,
         ref_model.shadow_writes
         ));
    $display(
        "MEASURE %s reads_checked %0d grants, %0d words differ from the shadow (target every read matches)",
        test_name, ref_model.grants_checked, ref_model.words_mismatched);
  endtask

  function automatic void measure(string name, real value, string unit, string target);
    $display("MEASURE %s %s %0.3f %s (target %s)", test_name, name, value, unit, target);
  endfunction

  // Tests, by feature
  `include "cha_tb_tests_basic.svh"
  `include "cha_tb_tests_traffic.svh"
  `include "cha_tb_tests_rate.svh"
  `include "cha_tb_tests_review.svh"
  `include "cha_tb_tests_regs.svh"
  `include "cha_tb_tests_errors.svh"
  `include "cha_tb_tests_quiesce.svh"
  `include "cha_tb_tests_credits.svh"
  `include "cha_tb_tests_failure.svh"
  `include "cha_tb_tests_victims.svh"
  `include "cha_tb_tests_gaps.svh"
  `include "cha_tb_cases.svh"
  `include "cha_tb_tests_coverage.svh"
  `include "cha_tb_tests_dbuf.svh"
  `include "cha_tb_tests_late.svh"

  // ---------------------------------------------------------------------------
  // Test selection, watchdog and verdict

  task automatic run_test();
    case (test_name)
      "reset_first_cycle": test_reset_first_cycle();
      "host_basic": test_host_basic();
      "region_basic": test_region_basic();
      "mixed_random": test_mixed_random();
      "ingress_rate": test_ingress_rate();
      "r_busy_read": test_r_busy(0);
      "r_busy_mixed": test_r_busy(1);
      "r_busy_full_filter": test_r_busy_full_filter();
      "miss_to_ar": test_miss_to_ar();
      "reads_48_in_flight": test_reads_48_in_flight();
      "write_partial_order": test_write_partial_order();
      "tracker_reuse": test_tracker_reuse();
      "raw_order": test_raw_order();
      "conflicted_no_lookup": test_conflicted_no_lookup();
      "reset_mid_traffic": test_reset_mid_traffic();
      "errors": test_errors();
      "hot_lines": test_hot_lines();
      "hot_lines_fast": test_hot_lines_fast();
      "unexpected_messages": test_unexpected_messages();
      "early_recall_answer": test_early_recall_answer();
      "mixed_random_all_regions": test_mixed_random_all_regions();
      "quiesce_credit_behind_walk": test_quiesce_credit_behind_walk();
      "reload_stale_response": test_reload_stale_response();
      "fail_before_data": test_fail_before_data();
      "fail_after_error_data": test_fail_after_error_data();
      "fail_with_error_queued": test_fail_with_error_queued();
      "poison_partial_write": test_poison_partial_write();
      "drain": test_drain(1);
      "drain_clean": test_drain(0);
      "drain_loaded": test_drain_loaded(0);
      "drain_loaded_stress": test_drain_loaded(1);
      "drain_loaded_clean": test_drain_loaded(0, 0);
      "drain_loaded_w_busy": test_drain_loaded(0, 1, 1);
      "quiesce_read_own_behind_walk": test_quiesce_read_own_behind_walk();
      "region_failure": test_region_failure();
      "quiesce_reenable": test_quiesce_reenable();
      "filter_overflow": test_filter_overflow();
      "mem_errors_random": test_mem_errors_random();
      "rand_overflow": test_rand_overflow();
      "wb_merge": test_wb_merge();
      "victim_back_to_back": test_victim_back_to_back();
      "victim_fifo_wait": test_victim_fifo_wait();
      "walk_spawn_race": test_walk_spawn_race();
      "mixed_random_stalls": test_mixed_random_stalls();
      "regs_access": test_regs_access();
      "irq_sources": test_irq_sources();
      "quiesce_software": test_quiesce_software();
      "credit_overrun_active": test_credit_overrun_active();
      "credit_overrun_quiesce": test_credit_overrun_quiesce();
      "credit_overrun_reenable": test_credit_overrun_reenable();
      "quiesce_request_at_isolation": test_quiesce_request_at_isolation();
      "quiesce_stuck_request": test_quiesce_stuck_request();
      "reset_apb_in_flight": test_reset_apb_in_flight();
      "first_cycle_after_reset": test_first_cycle_after_reset();
      "errlog_records": test_errlog_records();
      "errlog_overflow": test_errlog_overflow();
      "errors_back_to_back": test_errors_back_to_back();
      "mem_error_records": test_mem_error_records();
      "two_region_timeout": test_two_region_timeout();
      "stale_flood": test_stale_flood();
      "stale_flood_mixed": test_stale_flood_mixed();
      "fail_read_own_at_port": test_fail_read_own_at_port();
      "dbuf_bank_share": test_dbuf_bank_share();
      "dbuf_same_cycle_merge": test_dbuf_same_cycle_merge();
      "dbuf_read_contest": test_dbuf_read_contest();
      "dbuf_two_streams": test_dbuf_two_streams();
      "register_decode": test_register_decode();
      "unexpected_tracker_numbers": test_unexpected_tracker_numbers();
      "error_answers": test_error_answers();
      "credit_drop_refill_owed": test_credit_drop_refill_owed();
      "credit_count_failed": test_credit_count_failed();
      "fail_behind_full_alloc_fifo": test_fail_behind_full_alloc_fifo();
      "victim_start_queue_full": test_victim_start_queue_full();
      "victim_bound_worst": test_victim_bound_worst();
      "timeout_recall_beats": test_timeout_recall_beats();
      "shared_txn_id": test_shared_txn_id();
      default: begin
        if (test_name.len() > 5 && test_name.substr(0, 4) == "case_")
          run_case(test_name.substr(5, test_name.len() - 1));
        else fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endtask

  task automatic watchdog();
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = WATCHDOG_CYCLES;
    while (cycle < limit && error_count == 0) tick();
    if (error_count == 0) fail($sformatf("watchdog: test still running after %0d cycles", limit));
    else tick(STOP_AFTER_ERROR);
  endtask

  initial begin
    int unsigned strap;
    rst_n = 1'b0;
    test_done = 0;
    next_fresh_index = 'h100000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "host_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(seed);
    if (!$value$plusargs("instance=%d", strap)) strap = seed % 4;
    instance_id_strap = INSTANCE_W'(strap);
    instance_id = instance_id_strap;
    build();
    epoch_tracked = 1;
    for (int r = 0; r < NUM_REGIONS; r++) region_epoch_expected[r] = 0;
    $display("TEST %s starting: seed %0d, instance %0d", test_name, seed, instance_id);
    fork
      run_test();
      watchdog();
    join_any
    test_done = 1;
    if (error_count == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED: %s", test_name, first_error);
      $error("TEST %s FAILED", test_name);
    end
    $finish;
  end

endmodule
