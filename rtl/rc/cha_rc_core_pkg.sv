// Region cache pipeline and miss table definitions

package cha_rc_core_pkg;

  import cha_pkg::*;
  import cha_rc_pkg::*;

  // Index of a per-home array; with one home every index is 0
  function automatic int unsigned home_index(cha_rc_home_t home);
    return (RC_HOMES > 1) ? int'(home) : 0;
  endfunction

  // Miss entry kinds
  typedef enum logic [1:0] {
    ENTRY_MISS   = 2'h0,
    ENTRY_REPLAY = 2'h1,
    ENTRY_ERROR  = 2'h2,
    ENTRY_DONE   = 2'h3
  } cha_rc_entry_kind_e;

  // Pipeline operations
  typedef enum logic [2:0] {
    PIPE_OP_NONE   = 3'h0,
    PIPE_OP_ABORT  = 3'h1,
    PIPE_OP_FILL   = 3'h2,
    PIPE_OP_RECALL = 3'h3,
    PIPE_OP_REPLAY = 3'h4,
    PIPE_OP_ERROR  = 3'h5,
    PIPE_OP_RETRY  = 3'h6,
    PIPE_OP_NEW    = 3'h7
  } cha_rc_pipe_op_e;

  // Miss table actions of the operation leaving S1
  typedef enum logic [2:0] {
    MISS_ACT_NONE   = 3'h0,
    MISS_ACT_ALLOC  = 3'h1,
    MISS_ACT_JOIN   = 3'h2,
    MISS_ACT_PARK   = 3'h3,
    MISS_ACT_FILL   = 3'h4,
    MISS_ACT_POP    = 3'h5,
    MISS_ACT_REMISS = 3'h6,
    MISS_ACT_ABORT  = 3'h7
  } cha_rc_miss_act_e;

  // A waiting request offered to S0 by the miss table
  typedef struct packed {
    cha_rc_miss_idx_t entry;
    cha_rc_tag_t tag;
    cha_line_t line;
    logic beat;
    cha_rc_acc_op_e opcode;
  } cha_rc_cand_t;

  // Request payload kept per tag
  typedef struct packed {
    logic [BE_W-1:0]   byte_en;
    logic [DATA_W-1:0] data;
  } cha_rc_payload_t;

  typedef struct packed {
    cha_rc_miss_act_e act;
    cha_rc_miss_idx_t entry;
    cha_rc_tag_t tag;
    cha_line_t line;
    logic retry_done;
    logic unpark;
    logic second;
  } cha_rc_miss_update_t;

  // Operation moving from S0 to S1
  typedef struct packed {
    cha_rc_pipe_op_e op;
    cha_rc_miss_idx_t entry;
    cha_rc_tag_t tag;
    cha_line_t line;
    logic beat;
    cha_rc_acc_op_e opcode;
    cha_rc_home_t home;
    logic [TXN_ID_W-1:0] trk;
    logic second;
    cha_rc_tag_t second_tag;
    logic second_beat;
  } cha_rc_s1_op_t;

endpackage
