// Formal environment definitions

package cha_formal_pkg;
  import cha_pkg::*;

  // Two lines of instance 1 in filter set 1, with different tags
  localparam logic [INSTANCE_W-1:0] FORMAL_INSTANCE = 2'd1;
  localparam int unsigned NUM_LINES = 2;
  localparam logic [ADDR_W-1:0] LINE0_ADDR = ADDR_W'(32'h0000_0140);
  localparam logic [ADDR_W-1:0] LINE1_ADDR = ADDR_W'(32'h0000_0540);

  // With fair readiness, a channel stalled by its free choice is forced ready after this
  // many cycles
  localparam int unsigned FAIR_STALL = 2;

  // Line state as one requester sees it
  typedef enum logic [1:0] {
    LINE_INVALID   = 2'd0,
    LINE_SHARED    = 2'd1,
    LINE_EXCLUSIVE = 2'd2,
    LINE_DIRTY     = 2'd3
  } cha_line_state_e;

  // Free choices of one requester, new every cycle
  typedef struct packed {
    logic req_go;
    logic req_line;
    logic req_kind;
    logic store_go;
    logic store_line;
    logic snp_ready;
    logic rsp_ready;
    logic dat_ready;
    logic beat_swap;
    logic hang;
  } cha_agent_choice_t;

  // Free choices of the memory model
  typedef struct packed {
    logic ar_ready;
    logic r_go;
    logic aw_ready;
    logic w_ready;
    logic b_go;
    logic r_error;
    logic r_poison;
    logic b_error;
  } cha_memory_choice_t;

endpackage
