// Cartmel-HA shared definitions

package cha_pkg;

  // Sizes
`ifdef CHA_FORMAL_SIZE
  localparam int unsigned NUM_REGIONS = 2;
  localparam int unsigned NUM_TRACKERS = 4;
  localparam int unsigned NUM_VICTIMS = 1;
  localparam int unsigned VICTIM_RESERVE = 1;
  localparam int unsigned SF_SETS = 4;
  localparam int unsigned SF_WAYS = 2;
  localparam int unsigned REGION_CREDITS = 2;
  localparam int unsigned MEM_READS = 4;
  localparam int unsigned WB_LINES = 2;
  localparam int unsigned WB_ISSUED = 2;
  localparam int unsigned WALK_MAX = 1;
  localparam int unsigned ALLOC_FIFO_DEPTH = 4;
`else
  localparam int unsigned NUM_REGIONS = 4;
  localparam int unsigned NUM_TRACKERS = 64;
  localparam int unsigned NUM_VICTIMS = 24;
  localparam int unsigned VICTIM_RESERVE = 16;
  localparam int unsigned SF_SETS = 512;
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned REGION_CREDITS = 8;
  localparam int unsigned MEM_READS = 48;
  localparam int unsigned WB_LINES = 16;
  localparam int unsigned WB_ISSUED = 32;
  localparam int unsigned WALK_MAX = 16;
  localparam int unsigned ALLOC_FIFO_DEPTH = 64;
`endif

  // Derived sizes
  localparam int unsigned NUM_PORTS = NUM_REGIONS + 1;
  localparam int unsigned HOST_PORT = NUM_REGIONS;
  // Entries that requests and walk transactions may hold; the rest are kept for victims
  localparam int unsigned REQUEST_LIMIT = NUM_TRACKERS - VICTIM_RESERVE;
  localparam int unsigned REGION_W = (NUM_REGIONS > 1) ? $clog2(NUM_REGIONS) : 1;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);
  localparam int unsigned TRK_W = $clog2(NUM_TRACKERS);
  localparam int unsigned VICTIM_W = (NUM_VICTIMS > 1) ? $clog2(NUM_VICTIMS) : 1;
  localparam int unsigned CREDIT_W = $clog2(REGION_CREDITS + 1);
  // Read-owns of quiescing regions waiting for their walk recall, at most one per held credit
  localparam int unsigned HANDOFF_DEPTH = NUM_REGIONS * REGION_CREDITS;

  // Address layout
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned INSTANCE_W = 2;
  localparam int unsigned LINE_W = ADDR_W - OFFSET_W;
  localparam int unsigned SET_W = $clog2(SF_SETS);
  localparam int unsigned SET_LSB = OFFSET_W + INSTANCE_W;
  localparam int unsigned TAG_LSB = SET_LSB + SET_W;
  localparam int unsigned TAG_W = ADDR_W - TAG_LSB;
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned PLRU_W = SF_WAYS - 1;

  // Data layout
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BEATS = 2;
  localparam int unsigned BEAT_W = 1;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned POISON_W = DATA_W / 64;
  localparam int unsigned TXN_ID_W = 8;
  localparam int unsigned EPOCH_W = 2;

  // Memory port
  localparam int unsigned AXI_ID_W = TRK_W;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam logic [AXI_ID_W-1:0] AXI_WRITE_ID = '0;
  localparam logic [AXI_LEN_W-1:0] AXI_LINE_LEN = AXI_LEN_W'(BEATS - 1);
  localparam logic [AXI_SIZE_W-1:0] AXI_BEAT_SIZE = AXI_SIZE_W'($clog2(BE_W));
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;

  // Register port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned WALK_LIMIT_W = $clog2(WALK_MAX + 1);

  typedef logic [LINE_W-1:0] cha_line_t;
  typedef logic [SET_W-1:0] cha_set_t;
  typedef logic [TAG_W-1:0] cha_tag_t;
  typedef logic [TRK_W-1:0] cha_trk_t;
  typedef logic [PORT_W-1:0] cha_port_t;
  typedef logic [REGION_W-1:0] cha_region_t;
  typedef logic [VICTIM_W-1:0] cha_victim_t;
  typedef logic [EPOCH_W-1:0] cha_epoch_t;

  // Request opcodes, shared by the host and the regions
  typedef enum logic [3:0] {
    OP_NONE          = 4'h0,
    OP_READ_SHARED   = 4'h1,
    OP_READ_UNIQUE   = 4'h2,
    OP_CLEAN_UNIQUE  = 4'h3,
    OP_WRITEBACK     = 4'h4,
    OP_EVICT         = 4'h5,
    OP_READ_OWN      = 4'h6,
    OP_WRITE_PARTIAL = 4'h7,
    // Internal only: a walk transaction that recalls or scrubs one line
    OP_WALK          = 4'hc
  } cha_opcode_e;

  typedef enum logic [1:0] {
    SNP_NONE       = 2'h0,
    SNP_INVALIDATE = 2'h1,
    SNP_RECALL     = 2'h2
  } cha_snp_op_e;

  typedef enum logic [3:0] {
    RSP_NONE         = 4'h0,
    RSP_COMP         = 4'h1,
    RSP_COMP_DATAREQ = 4'h2,
    RSP_ACK          = 4'h3,
    RSP_SNP_ACK      = 4'h4,
    RSP_SNP_ACK_DATA = 4'h5
  } cha_rsp_op_e;

  typedef enum logic [1:0] {
    GRANT_NONE   = 2'h0,
    GRANT_SHARED = 2'h1,
    GRANT_UNIQUE = 2'h2,
    GRANT_OWNED  = 2'h3
  } cha_grant_e;

  // Port messages
  typedef struct packed {
    cha_opcode_e opcode;
    logic [TXN_ID_W-1:0] txn_id;
    logic [ADDR_W-1:0] addr;
    cha_epoch_t epoch;
  } cha_req_t;

  typedef struct packed {
    cha_snp_op_e opcode;
    logic [TXN_ID_W-1:0] trk_id;
    logic [ADDR_W-1:0] addr;
  } cha_snp_t;

  // The requester's transaction ID goes out only; every message carries the tracker number
  typedef struct packed {
    cha_rsp_op_e opcode;
    logic [TXN_ID_W-1:0] txn_id;
    logic [TXN_ID_W-1:0] trk_id;
    cha_grant_e grant;
    logic error;
    cha_epoch_t epoch;
  } cha_rsp_t;

  typedef struct packed {
    logic [TXN_ID_W-1:0] txn_id;
    logic [TXN_ID_W-1:0] trk_id;
    logic [BEAT_W-1:0] beat;
    cha_grant_e grant;
    logic error;
    cha_epoch_t epoch;
    logic [BE_W-1:0] byte_en;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0] data;
  } cha_dat_t;

  // AXI5 manager channels
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_BURST_W-1:0] burst;
  } cha_axi_ax_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
    logic last;
    logic [POISON_W-1:0] poison;
  } cha_axi_r_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BE_W-1:0] strb;
    logic last;
    logic [POISON_W-1:0] poison;
  } cha_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_RESP_W-1:0] resp;
  } cha_axi_b_t;

  // Region state
  typedef enum logic [1:0] {
    REGION_ISOLATED  = 2'h0,
    REGION_ACTIVE    = 2'h1,
    REGION_QUIESCING = 2'h2,
    REGION_FAILED    = 2'h3
  } cha_region_state_e;

  typedef struct packed {
    logic enable;
    cha_line_t base;
    cha_line_t limit;
  } cha_window_t;

  // Error log
  typedef enum logic [3:0] {
    ERR_NONE        = 4'h0,
    ERR_WINDOW      = 4'h1,
    ERR_INSTANCE    = 4'h2,
    ERR_OPCODE      = 4'h3,
    ERR_STALE_EPOCH = 4'h4,
    ERR_ISOLATED    = 4'h5,
    ERR_UNEXP_RSP   = 4'h6,
    ERR_UNEXP_DATA  = 4'h7,
    ERR_MEM_RRESP   = 4'h8,
    ERR_MEM_BRESP   = 4'h9,
    ERR_MEM_POISON  = 4'ha,
    ERR_TIMEOUT     = 4'hb,
    ERR_NO_CREDIT   = 4'hc
  } cha_err_e;

  typedef struct packed {
    cha_err_e code;
    cha_port_t port;
    logic [ADDR_W-1:0] addr;
    logic [TXN_ID_W-1:0] txn_id;
  } cha_err_rec_t;

  // Error log lanes, one record per lane per cycle, in the order records of one cycle enter
  localparam int unsigned ING_ERR_LANES = 2 * NUM_PORTS + NUM_REGIONS + 1;
  localparam int unsigned ING_LANE_CHECK = 0;
  localparam int unsigned ING_LANE_REQ = 1;
  localparam int unsigned ING_LANE_RSP = ING_LANE_REQ + NUM_REGIONS;
  localparam int unsigned ING_LANE_DAT = ING_LANE_RSP + NUM_PORTS;
  localparam int unsigned MEM_ERR_LANES = 2;
  localparam int unsigned MEM_LANE_READ = 0;
  localparam int unsigned MEM_LANE_WRITE = 1;
  localparam int unsigned ERR_LANE_INGRESS = 0;
  localparam int unsigned ERR_LANE_TRACKER = ERR_LANE_INGRESS + ING_ERR_LANES;
  localparam int unsigned ERR_LANE_SNOOP = ERR_LANE_TRACKER + 1;
  localparam int unsigned ERR_LANE_MEM = ERR_LANE_SNOOP + 1;
  localparam int unsigned ERR_LANE_TIMEOUT = ERR_LANE_MEM + MEM_ERR_LANES;
  localparam int unsigned ERR_LANES = ERR_LANE_TIMEOUT + NUM_REGIONS;

  // Drops of one region in one cycle, one a channel
  localparam int unsigned DROP_COUNT_W = 2;

  // Ingress to tracker: one checked request a cycle
  typedef struct packed {
    cha_port_t port;
    cha_opcode_e opcode;
    logic [TXN_ID_W-1:0] txn_id;
    cha_line_t line;
    cha_err_e error;
  } cha_ing_req_t;

  // Ingress to tracker and snoop engine: one inbound response a cycle
  typedef struct packed {
    cha_port_t port;
    cha_rsp_op_e opcode;
    cha_trk_t trk;
  } cha_ing_rsp_t;

  // Data buffer write, from the ingress or the memory interface
  typedef struct packed {
    cha_trk_t slot;
    logic [BEAT_W-1:0] beat;
    logic [BE_W-1:0] byte_en;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0] data;
  } cha_dbuf_wr_t;

  // Data buffer read result
  typedef struct packed {
    logic [BE_W-1:0] byte_valid;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0] data;
  } cha_dbuf_rd_t;

  // Tracker to snoop filter: one lookup a cycle
  typedef enum logic [1:0] {
    LKP_NEW    = 2'h0,
    LKP_REPLAY = 2'h1,
    LKP_WALK   = 2'h2
  } cha_lkp_kind_e;

  typedef struct packed {
    cha_trk_t trk;
    cha_lkp_kind_e kind;
    cha_opcode_e opcode;
    cha_port_t port;
    cha_region_t walk_region;
    cha_line_t line;
  } cha_lookup_t;

  // Filter entry, one way
  typedef struct packed {
    cha_tag_t tag;
    logic owner_valid;
    cha_region_t owner;
    logic host_present;
  } cha_sf_entry_t;

  // Snoop filter decision: the action list of one transaction
  typedef struct packed {
    cha_trk_t trk;
    logic park;
    cha_victim_t park_slot;
    logic alloc_wait;
    logic snoop_host;
    logic recall;
    cha_region_t recall_region;
    logic read_mem;
    logic data_request;
    logic send_data;
    logic send_comp;
    cha_grant_e grant;
    logic write_mem;
    logic wait_ack;
    logic poison;
  } cha_decision_t;

  // Snoop filter victim, started on a tracker entry
  typedef struct packed {
    cha_victim_t slot;
    cha_line_t line;
    logic owner_valid;
    cha_region_t owner;
    logic host_present;
  } cha_victim_rec_t;

  // Walk: one row read and the lines it spawns
  typedef struct packed {
    cha_set_t set;
    logic [SF_WAYS-1:0] owned;
    logic [SF_WAYS-1:0][REGION_W-1:0] owner;
    logic [SF_WAYS-1:0][TAG_W-1:0] tag;
  } cha_walk_row_t;

  typedef struct packed {
    cha_line_t line;
    cha_region_t region;
  } cha_spawn_t;

  // Tracker to snoop engine
  typedef struct packed {
    cha_trk_t trk;
    cha_port_t port;
    cha_line_t line;
  } cha_snp_cmd_t;

  // Tracker to response unit
  typedef enum logic [1:0] {
    RSPK_COMP    = 2'h0,
    RSPK_DATAREQ = 2'h1,
    RSPK_DATA    = 2'h2
  } cha_rsp_kind_e;

  typedef struct packed {
    cha_port_t port;
    cha_rsp_kind_e kind;
    logic [TXN_ID_W-1:0] txn_id;
    cha_grant_e grant;
    logic error;
    logic poison;
    cha_trk_t slot;
  } cha_rsp_cmd_t;

  // Tracker to memory interface
  typedef struct packed {
    cha_trk_t trk;
    cha_line_t line;
  } cha_mem_rd_t;

  typedef struct packed {
    cha_trk_t slot;
    cha_line_t line;
    logic poison;
  } cha_mem_wr_t;

  typedef struct packed {
    cha_trk_t trk;
    logic error;
  } cha_mem_rd_done_t;

  // Helpers
  function automatic cha_set_t line_set(cha_line_t line);
    return line[SET_LSB-OFFSET_W+:SET_W];
  endfunction

  function automatic cha_tag_t line_tag(cha_line_t line);
    return line[TAG_LSB-OFFSET_W+:TAG_W];
  endfunction

  function automatic logic [ADDR_W-1:0] line_addr(cha_line_t line);
    return {line, {OFFSET_W{1'b0}}};
  endfunction

  function automatic cha_port_t region_port(cha_region_t region);
    return cha_port_t'(region);
  endfunction

  // Byte enables to a bit mask of a beat
  function automatic logic [DATA_W-1:0] expand_bytes(logic [BE_W-1:0] byte_mask);
    logic [DATA_W-1:0] result;
    for (int unsigned byte_index = 0; byte_index < BE_W; byte_index++) begin
      result[byte_index*8+:8] = {8{byte_mask[byte_index]}};
    end
    return result;
  endfunction

  // Clear a clean word only when it is written whole, otherwise OR in the new poison
  function automatic logic [POISON_W-1:0] merge_poison(
      logic [POISON_W-1:0] old_poison, logic [POISON_W-1:0] new_poison, logic [BE_W-1:0] byte_mask);
    logic [POISON_W-1:0] result;
    for (int unsigned word = 0; word < POISON_W; word++) begin
      if ((byte_mask[word*8+:8] == '1) && !new_poison[word]) result[word] = 1'b0;
      else result[word] = old_poison[word] | new_poison[word];
    end
    return result;
  endfunction

endpackage
