// Region cache shared definitions

package cha_rc_pkg;

  import cha_pkg::*;

  // Sizes
`ifdef CHA_FORMAL_SIZE
  localparam int unsigned RC_HOMES = 1;
  localparam int unsigned RC_SETS = 2;
  localparam int unsigned RC_WAYS = 2;
  localparam int unsigned RC_MISS = 2;
  localparam int unsigned RC_WB = 2;
  localparam int unsigned RC_TAGS = 4;
  localparam int unsigned RC_CDC_DEPTH = 4;
  localparam int unsigned RC_RECALL_DEPTH = 2;
`else
  localparam int unsigned RC_HOMES = 4;
  localparam int unsigned RC_SETS = 256;
  localparam int unsigned RC_WAYS = 8;
  localparam int unsigned RC_MISS = 32;
  localparam int unsigned RC_WB = 64;
  localparam int unsigned RC_TAGS = 64;
  localparam int unsigned RC_CDC_DEPTH = 16;
  localparam int unsigned RC_RECALL_DEPTH = 4;
`endif

  // Derived sizes
  localparam int unsigned RC_HOME_W = (RC_HOMES > 1) ? $clog2(RC_HOMES) : 1;
  localparam int unsigned RC_SET_W = $clog2(RC_SETS);
  localparam int unsigned RC_WAY_W = $clog2(RC_WAYS);
  localparam int unsigned RC_PLRU_W = RC_WAYS - 1;
  localparam int unsigned RC_MISS_W = $clog2(RC_MISS);
  localparam int unsigned RC_WB_W = $clog2(RC_WB);
  localparam int unsigned RC_TAG_W = $clog2(RC_TAGS);
  localparam int unsigned RC_CTAG_W = LINE_W - RC_SET_W;
  localparam int unsigned RC_REQS_W = $clog2(RC_TAGS + 1);
  // Lines of one home: the home index is the low part of the set index
  localparam int unsigned RC_HOME_LINES = RC_SETS * RC_WAYS / RC_HOMES;
  localparam int unsigned RC_LINES_W = $clog2(RC_HOME_LINES + 1);
  localparam int unsigned RC_TIMEOUT_W = 24;
  localparam int unsigned RC_LOG_DEPTH = 8;

  // Transaction IDs of the cache's requests: bit 7 picks the table, the low bits the entry
  localparam int unsigned RC_TXN_TABLE_BIT = TXN_ID_W - 1;

  typedef logic [RC_HOME_W-1:0] cha_rc_home_t;
  typedef logic [RC_SET_W-1:0] cha_rc_set_t;
  typedef logic [RC_WAY_W-1:0] cha_rc_way_t;
  typedef logic [RC_CTAG_W-1:0] cha_rc_ctag_t;
  typedef logic [RC_MISS_W-1:0] cha_rc_miss_idx_t;
  typedef logic [RC_WB_W-1:0] cha_rc_wb_idx_t;
  typedef logic [RC_TAG_W-1:0] cha_rc_tag_t;

  // Accelerator port
  typedef enum logic {
    ACC_LOAD  = 1'b0,
    ACC_STORE = 1'b1
  } cha_rc_acc_op_e;

  // Bits [4:0] of addr are ignored, bit 5 selects the beat
  typedef struct packed {
    cha_rc_acc_op_e opcode;
    cha_rc_tag_t tag;
    logic [ADDR_W-1:0] addr;
    logic [BE_W-1:0] byte_en;
    logic [DATA_W-1:0] data;
  } cha_rc_acc_req_t;

  typedef struct packed {
    cha_rc_acc_op_e opcode;
    cha_rc_tag_t tag;
    logic error;
    logic [POISON_W-1:0] poison;
    logic [DATA_W-1:0] data;
  } cha_rc_acc_rsp_t;

  // One whole line with its poison, beat 0 in the low half
  typedef struct packed {
    logic [BEATS-1:0][POISON_W-1:0] poison;
    logic [BEATS-1:0][DATA_W-1:0]   data;
  } cha_rc_line_data_t;

  // Home to pipeline: one recall a cycle, picked across the homes
  typedef struct packed {
    cha_rc_home_t home;
    logic [TXN_ID_W-1:0] trk_id;
    cha_line_t line;
  } cha_rc_recall_t;

  // Pipeline to home: the answer to one recall, data from the array or a writeback entry
  typedef struct packed {
    cha_rc_home_t home;
    logic [TXN_ID_W-1:0] trk_id;
    logic with_data;
    cha_rc_line_data_t line_data;
  } cha_rc_recall_answer_t;

  // Miss table to home: a read-own ready to go
  typedef struct packed {
    cha_rc_miss_idx_t entry;
    cha_line_t line;
  } cha_rc_miss_req_t;

  // Writeback table to home: a writeback or an evict ready to go
  typedef struct packed {
    logic writeback;
    cha_rc_wb_idx_t entry;
    cha_line_t line;
  } cha_rc_wb_req_t;

  // Writeback table to home: both beats of a writeback after its data request
  typedef struct packed {
    logic [TXN_ID_W-1:0] trk_id;
    cha_rc_line_data_t   line_data;
  } cha_rc_wb_data_t;

  // Pipeline to writeback table: a fill's victim, into the entry reserved for it
  typedef struct packed {
    cha_line_t line;
    logic dirty;
    cha_rc_line_data_t line_data;
  } cha_rc_victim_t;

  // Error log
  typedef enum logic [3:0] {
    RC_ERR_NONE         = 4'h0,
    RC_ERR_ANSWER       = 4'h1,
    RC_ERR_MISS_TIMEOUT = 4'h2,
    RC_ERR_WB_TIMEOUT   = 4'h3,
    RC_ERR_UNEXP_RSP    = 4'h4,
    RC_ERR_UNEXP_DATA   = 4'h5,
    RC_ERR_UNEXP_RECALL = 4'h6,
    RC_ERR_ABORT        = 4'h7
  } cha_rc_err_e;

  typedef struct packed {
    cha_rc_err_e code;
    cha_rc_home_t home;
    cha_line_t line;
    logic [TXN_ID_W-1:0] id;
  } cha_rc_err_rec_t;

  // Error lanes into the log, one record a lane a cycle, stored in lane order
  localparam int unsigned RC_LANE_HOME = 0;
  localparam int unsigned RC_LANE_MISS = RC_LANE_HOME + RC_HOMES;
  localparam int unsigned RC_LANE_WB = RC_LANE_MISS + RC_HOMES;
  localparam int unsigned RC_LANE_PIPE = RC_LANE_WB + RC_HOMES;
  localparam int unsigned RC_ERR_LANES = RC_LANE_PIPE + 1;

  // Counter events of one cycle
  localparam int unsigned RC_EVENT_W = 3;

  typedef struct packed {
    logic hit;
    logic miss;
    logic [RC_EVENT_W-1:0] recall;
    logic [RC_EVENT_W-1:0] recall_data;
    logic [RC_EVENT_W-1:0] writebacks;
    logic [RC_EVENT_W-1:0] evicts;
    logic [RC_EVENT_W-1:0] error_answers;
    logic [RC_EVENT_W-1:0] timeouts;
  } cha_rc_events_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] RC_REG_FAB_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] RC_REG_FAB_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] RC_REG_MISS_TIMEOUT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] RC_REG_HOME_CMD = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] RC_REG_HOME_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] RC_REG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] RC_REG_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] RC_REG_LINES_VALID = 12'h020;
  localparam logic [APB_ADDR_W-1:0] RC_REG_ERRLOG_INFO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] RC_REG_ERRLOG_ADDR_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] RC_REG_ERRLOG_ADDR_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] RC_REG_ERRLOG_POP = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] RC_REG_ERRLOG_STATUS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] RC_REG_COUNTER = 12'h080;
  localparam logic [APB_ADDR_W-1:0] RC_REG_COUNTER_CLEAR = 12'h0a0;
  localparam int unsigned RC_COUNTERS = 8;
  localparam logic [RC_TIMEOUT_W-1:0] RC_MISS_TIMEOUT_RESET = 24'h01_0000;

  // Address helpers
  function automatic cha_line_t rc_addr_line(logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  function automatic logic rc_addr_beat(logic [ADDR_W-1:0] addr);
    return addr[OFFSET_W-1];
  endfunction

  function automatic cha_rc_set_t rc_line_set(cha_line_t line);
    return line[RC_SET_W-1:0];
  endfunction

  function automatic cha_rc_ctag_t rc_line_ctag(cha_line_t line);
    return line[LINE_W-1:RC_SET_W];
  endfunction

  function automatic cha_rc_home_t rc_line_home(cha_line_t line);
    return (RC_HOMES > 1) ? line[RC_HOME_W-1:0] : '0;
  endfunction

  function automatic cha_rc_home_t rc_set_home(cha_rc_set_t set);
    return (RC_HOMES > 1) ? set[RC_HOME_W-1:0] : '0;
  endfunction

  function automatic logic [TXN_ID_W-1:0] rc_miss_txn(cha_rc_miss_idx_t entry);
    return TXN_ID_W'(entry);
  endfunction

  function automatic logic [TXN_ID_W-1:0] rc_wb_txn(cha_rc_wb_idx_t entry);
    logic [TXN_ID_W-1:0] txn;
    txn = TXN_ID_W'(entry);
    txn[RC_TXN_TABLE_BIT] = 1'b1;
    return txn;
  endfunction

endpackage
