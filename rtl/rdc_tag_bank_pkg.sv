// Tag pipeline types

package rdc_tag_bank_pkg;
  import rdc_pkg::*;

  typedef enum logic [1:0] {
    OP_PORT  = 2'd0,
    OP_FILL  = 2'd1,
    OP_SNOOP = 2'd2,
    OP_WALK  = 2'd3
  } op_kind_e;

  // One pipeline operation; fields unused by its kind are zero
  typedef struct packed {
    op_kind_e               kind;
    logic [BANK_LINE_W-1:0] line;
    logic [PORT_W-1:0]      port;
    logic [SLOT_W-1:0]      slot;
    logic                   write;
    logic [MSHR_W-1:0]      mshr;
    logic [WAY_W-1:0]       way;
    line_state_e            state;
    logic                   device;
    logic                   tag_only;
    logic [SNOOP_W-1:0]     tracker;
    snp_op_e                snp;
    logic                   flush;
    logic                   granted;
  } op_t;

  typedef tag_entry_t [NUM_WAYS-1:0] tag_row_t;

  // Lines a set walk acts on; a device-to-host walk leaves host-bias lines alone
  function automatic logic walk_acts(input line_state_e state, input logic device,
                                     input walk_op_e op);
    return (state != LINE_I) && ((op != WALK_FLUSH) || (state == LINE_M)) &&
           ((op != WALK_TO_HOST) || device);
  endfunction

endpackage
