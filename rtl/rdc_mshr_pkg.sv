// Miss tracker slice types

package rdc_mshr_pkg;
  import rdc_pkg::*;

  localparam int ENT_W = $clog2(MERGE_DEPTH);
  localparam int SPEC_CNT_W = $clog2(MERGE_DEPTH + 1);
  localparam int OUT_CNT_W = 3;
  localparam int BACKOFF_W = $clog2(RETRY_BACKOFF + 1);

  typedef enum logic [2:0] {
    PH_IDLE    = 3'd0,
    PH_SEND    = 3'd1,
    PH_WAIT    = 3'd2,
    PH_BACKOFF = 3'd3,
    PH_EVICT   = 3'd4,
    PH_FILL    = 3'd5,
    PH_DONE    = 3'd6
  } phase_e;

  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_WAIT = 2'd1,
    ENT_SPEC = 2'd2
  } ent_state_e;

  // Requester on the merge list
  typedef struct packed {
    ent_state_e        state;
    logic              write;
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
  } ent_t;

  // Control state of one MSHR
  typedef struct packed {
    phase_e                 phase;
    logic                   queued;
    logic                   upgrade;
    logic                   go_in;
    go_kind_e               go_kind;
    logic                   data_in;
    logic                   poisoned;
    logic                   ev_drop;
    logic                   err;
    logic                   fill_issued;
    logic                   wrow_pend;
    logic                   commit_pend;
    logic                   squash_pend;
    logic [ATTEMPT_W-1:0]   attempt;
    logic [BACKOFF_W-1:0]   backoff;
    logic [OUT_CNT_W-1:0]   out_cnt;
    ent_t [MERGE_DEPTH-1:0] ent;
  } ctl_t;

  // Request fields fixed at allocation
  typedef struct packed {
    logic [BANK_LINE_W-1:0] line;
    logic [WAY_W-1:0]       way;
    logic                   device;
    logic                   to_device;
    logic                   walk;
    req_rd_e                rd_op;
    logic                   write;
    logic [STRB_W-1:0]      mask;
  } info_t;

endpackage
