// Decide stage of the tag pipeline

module rdc_tag_bank_decide
  import rdc_pkg::*;
(
    // Operation in the decide stage
    input logic                         i_port_op,
    input logic                         i_fill_op,
    input logic                         i_snp_op,
    input logic                         i_walk_op,
    input logic                         i_flush,
    input logic       [BANK_LINE_W-1:0] i_line,
    input logic       [     PORT_W-1:0] i_port,
    input logic       [     SLOT_W-1:0] i_slot,
    input logic                         i_write,
    input logic       [     STRB_W-1:0] i_strb,
    input snp_op_e                      i_snp,
    input logic       [    SNOOP_W-1:0] i_tracker,
    input logic       [      WAY_W-1:0] i_fill_way,
    input tag_entry_t                   i_fill_entry,
    input logic                         i_fill_tag_only,

    // Tag state after the in-flight bypass
    input tag_entry_t [NUM_WAYS-1:0] i_row,
    input logic                      i_hit,
    input logic       [   WAY_W-1:0] i_hit_way,
    input logic                      i_rmw_pending,
    input logic                      i_direct_write,
    input logic                      i_vic_read_ok,
    input logic                      i_hit_read_ok,
    input logic                      i_mask_moved,
    input logic                      i_hit_eligible,

    // Miss tracker and writeback buffer state
    input logic                    i_mshr_hit,
    input logic       [MSHR_W-1:0] i_mshr_idx,
    input logic                    i_merge_blocked,
    input logic                    i_own_mshr,
    input logic       [MSHR_W-1:0] i_own_mshr_idx,
    input wbb_cam_t                i_wbb,
    input logic                    i_own_wbb,
    input logic       [ WBB_W-1:0] i_own_wbb_idx,
    input bias_e                   i_bias,
    input logic                    i_hold,
    input logic                    i_mshr_walk,
    input logic                    i_fill_ahead,
    input logic                    i_mshr_upgrade,
    input logic                    i_mshr_free,
    input logic                    i_mshr_held,
    input logic                    i_mshr_stale,
    input logic       [MSHR_W-1:0] i_mshr_free_idx,
    input logic                    i_wbb_free,
    input logic                    i_wbb_kept,
    input logic                    i_wbb_stale,
    input logic       [ WBB_W-1:0] i_wbb_free_idx,
    input logic                    i_vic_found,
    input logic       [ WAY_W-1:0] i_vic_way,
    input tag_entry_t              i_vic_entry,

    // Ownership walk
    input logic                 i_walk_set,
    input walk_op_e             i_walk_kind,
    input logic                 i_walk_still,
    input logic     [WAY_W-1:0] i_walk_way,
    input logic                 i_walk_mshr_ok,
    input logic                 i_walk_wbb_ok,
    input logic                 i_walk_snooped,

    // Port result
    output logic      o_res_valid,
    output bank_res_t o_res,

    // Tag row write in C4
    output logic                   o_tag_we,
    output logic       [WAY_W-1:0] o_tag_way,
    output tag_entry_t             o_tag_entry,

    // Data array access
    output logic             o_data_en,
    output logic             o_data_we,
    output logic [WAY_W-1:0] o_data_way,
    output logic             o_rmw,

    // Miss tracker command and victim
    output logic      o_cmd_valid,
    output mshr_cmd_t o_cmd,
    output logic      o_vict_valid,
    output vict_t     o_vict,
    output logic      o_vict_data,

    // Snoop result and writeback-buffer action
    output logic                 o_snp_res_valid,
    output snp_res_t             o_snp_res,
    output logic                 o_snp_wbb_data,
    output logic                 o_wbb_snp_valid,
    output logic     [WBB_W-1:0] o_wbb_snp_idx,

    // Recency, fill completion and counters
    output logic                  o_touch,
    output logic      [WAY_W-1:0] o_touch_way,
    output logic                  o_fill_done,
    output bank_evt_t             o_evt,

    // Walk op outcome: way of the set done, line stepped or flush acted, else
    // walk it again; a set walk op that found no writeback entry for its way
    output logic o_walk_advance,
    output logic o_walk_wbb_miss,

    // Demand flush of a device-bias copy that a port request found, and the
    // device-bias line that this op takes, whose requests are woken
    output logic                   o_flush_req,
    output logic                   o_take_valid,
    output logic [BANK_LINE_W-1:0] o_take_line
);

  tag_entry_t              hit_entry;
  tag_entry_t              vic_entry;
  logic                    vic_valid;
  logic                    vic_dirty;
  logic                    vic_needs_entry;
  vict_kind_e              vic_kind;
  logic                    full_line;
  logic                    mshr_hit;
  logic       [MSHR_W-1:0] mshr_idx;
  wait_e                   mshr_wait;
  wait_e                   wbb_wait;
  logic                    own_flush;
  tag_entry_t              walk_entry;
  logic                    walk_dirty;
  logic                    walk_needs_entry;
  vict_kind_e              walk_kind;
  logic                    port_mshr_free;
  logic                    port_wbb_free;

  assign hit_entry = i_row[i_hit_way];
  assign vic_entry = i_vic_entry;
  assign full_line = &i_strb;

  // Victim handling by its own bias and state
  assign vic_valid = vic_entry.state != LINE_I;
  assign vic_dirty = vic_entry.state == LINE_M;
  assign vic_needs_entry = vic_dirty || (vic_entry.state == LINE_E && !vic_entry.device);
  assign vic_kind = !vic_dirty ? VICT_CLEAN_EVICT :
                    vic_entry.device ? VICT_DM_WRITE : VICT_DIRTY_EVICT;

  // Walked line: dirty lines and clean host-bias E lines (unless flushed) need an entry
  assign walk_entry = i_row[i_walk_way];
  assign walk_dirty = walk_entry.state == LINE_M;
  assign walk_needs_entry = walk_dirty ||
                            ((walk_entry.state == LINE_E) && !walk_entry.device &&
                             (i_walk_kind != WALK_FLUSH));
  assign walk_kind = !walk_dirty ? VICT_CLEAN_EVICT :
                     walk_entry.device ? VICT_DM_WRITE : VICT_DIRTY_EVICT;

  // MSHR of this line, own in-flight commands first
  assign mshr_hit = i_mshr_hit || i_own_mshr;
  assign mshr_idx = i_own_mshr ? i_own_mshr_idx : i_mshr_idx;

  // A port op that is no claimant while claimants wait finds no free MSHR. A
  // free index that may be the one allocated by the op in C4 retries at once.
  assign port_mshr_free = i_mshr_free && !i_mshr_held;
  assign mshr_wait = (i_mshr_stale && !i_mshr_held) ? WAIT_NOW : WAIT_MSHR_ANY;

  // A clean device-bias copy of a device-to-host region is its own flush.
  // Device memory already holds the data. Anything that stops a plain miss
  // leaves the request to the demand flush instead.
  assign own_flush = (hit_entry.state != LINE_M) && !mshr_hit && !i_wbb.hit && !i_own_wbb &&
                     port_mshr_free && !i_mask_moved && i_hit_eligible;

  // An entry kept for the walk is taken within a few cycles, so a port victim
  // retries at once rather than wait for the next entry to free
  assign port_wbb_free = i_wbb_free && !i_wbb_kept;
  assign wbb_wait = (i_wbb_stale || i_wbb_kept) ? WAIT_NOW : WAIT_WBB_ANY;

  // The touched way needs no decision: a fill's way, else the hit or the victim
  assign o_touch_way = i_fill_op ? i_fill_way : i_hit ? i_hit_way : i_vic_way;

  always_comb begin
    o_res_valid       = 1'b0;
    o_res             = '0;
    o_res.port        = i_port;
    o_res.slot        = i_slot;
    o_res.kind        = RES_PARK;
    o_res.resp        = AXI_RESP_OKAY;
    o_res.wait_kind   = WAIT_NOW;
    o_tag_we          = 1'b0;
    o_tag_way         = i_hit_way;
    o_tag_entry       = hit_entry;
    o_data_en         = 1'b0;
    o_data_we         = 1'b0;
    o_data_way        = i_hit_way;
    o_rmw             = 1'b0;
    o_cmd_valid       = 1'b0;
    o_cmd             = '0;
    o_cmd.op          = MCMD_ALLOC;
    o_cmd.idx         = i_mshr_free_idx;
    o_cmd.line        = i_line;
    o_cmd.way         = i_vic_way;
    o_cmd.device      = i_bias == BIAS_DEVICE;
    o_cmd.to_device   = i_bias == BIAS_TO_DEVICE;
    o_cmd.rd_op       = REQ_RD_SHARED;
    o_cmd.port        = i_port;
    o_cmd.slot        = i_slot;
    o_cmd.write       = i_write;
    o_cmd.strb        = i_strb;
    o_vict_valid      = 1'b0;
    o_vict.idx        = i_wbb_free_idx;
    o_vict.line       = {vic_entry.tag, i_line[SET_W-1:0]};
    o_vict.kind       = vic_kind;
    o_vict.walk       = 1'b0;
    o_vict_data       = 1'b0;
    o_snp_res_valid   = 1'b0;
    o_snp_res.tracker = i_tracker;
    o_snp_res.retry   = 1'b0;
    o_snp_res.rsp     = RSP_I;
    o_snp_wbb_data    = 1'b0;
    o_wbb_snp_valid   = 1'b0;
    o_wbb_snp_idx     = i_wbb.idx;
    o_touch           = 1'b0;
    o_fill_done       = 1'b0;
    o_evt             = '0;
    o_walk_advance    = 1'b0;
    o_walk_wbb_miss   = 1'b0;
    o_flush_req       = 1'b0;
    o_take_valid      = 1'b0;
    o_take_line       = i_line;

    if (i_write) begin
      o_cmd.rd_op = full_line ? REQ_RD_OWN_NODATA : REQ_RD_OWN;
    end else if (i_bias == BIAS_TO_DEVICE) begin
      o_cmd.rd_op = REQ_RD_OWN;
    end

    // Fill: install the line in its reserved way (a tag-only fill keeps the data)
    if (i_fill_op) begin
      o_tag_we    = 1'b1;
      o_tag_way   = i_fill_way;
      o_tag_entry = i_fill_entry;
      o_data_en   = !i_fill_tag_only;
      o_data_we   = !i_fill_tag_only;
      o_data_way  = i_fill_way;
      o_touch     = 1'b1;
      o_fill_done = 1'b1;
    end

    // Snoop: tag table, else the writeback buffer
    if (i_snp_op) begin
      o_snp_res_valid = 1'b1;

      // Clear the upgrade of the line's miss, which can be allocated after the
      // snoop's MSHR check. Once its S line is gone it must not answer RspS.
      if (i_snp == SNP_INV && i_hit && hit_entry.state == LINE_S && i_mshr_upgrade) begin
        o_cmd_valid = 1'b1;
        o_cmd.op    = MCMD_UNUPGRADE;
        o_cmd.idx   = mshr_idx;
      end

      if (i_hit) begin
        unique case (hit_entry.state)
          LINE_M: begin
            o_snp_res.rsp = RSP_FWD_M;
            o_data_en     = 1'b1;
            unique case (i_snp)
              SNP_DATA: o_tag_entry.state = LINE_S;
              SNP_CUR:  o_tag_entry.state = LINE_E;
              default:  o_tag_entry.state = LINE_I;
            endcase
          end
          LINE_E: begin
            o_snp_res.rsp = (i_snp == SNP_INV) ? RSP_I : RSP_S;
            unique case (i_snp)
              SNP_DATA: o_tag_entry.state = LINE_S;
              SNP_CUR:  o_tag_entry.state = LINE_E;
              default:  o_tag_entry.state = LINE_I;
            endcase
          end
          default: begin
            o_snp_res.rsp = (i_snp == SNP_INV) ? RSP_I : RSP_S;
            o_tag_entry.state = (i_snp == SNP_INV) ? LINE_I : LINE_S;
          end
        endcase
        o_tag_we = o_tag_entry.state != hit_entry.state;
      end else if (i_own_wbb) begin
        // Victim still on its way into the buffer; ask again after a wake
        o_snp_res.retry = 1'b1;
      end else if (i_wbb.hit) begin
        if (i_wbb.presented) begin
          o_snp_res.retry = 1'b1;
        end else begin
          unique case (i_wbb.kind)
            VICT_DIRTY_EVICT: begin
              o_snp_res.rsp   = RSP_FWD_M;
              o_snp_wbb_data  = 1'b1;
              o_wbb_snp_valid = 1'b1;
            end
            VICT_CLEAN_EVICT: begin
              o_snp_res.rsp   = (i_snp == SNP_INV) ? RSP_I : RSP_S;
              o_wbb_snp_valid = 1'b1;
            end
            default: begin
              o_snp_res.rsp = RSP_I;
            end
          endcase
        end
      end
    end

    // Set walk: invalidate the way taken from the snapshot if it still holds a
    // line in range, the way leaves like a victim
    if (i_walk_op && !i_flush && i_walk_set && i_walk_still) begin
      o_walk_wbb_miss = walk_needs_entry && !(i_wbb_free && i_walk_wbb_ok);
      if (!walk_needs_entry || (i_wbb_free && i_walk_wbb_ok)) begin
        o_walk_advance    = 1'b1;
        o_take_valid      = walk_entry.device;
        o_take_line       = {walk_entry.tag, i_line[SET_W-1:0]};
        o_tag_we          = 1'b1;
        o_tag_way         = i_walk_way;
        o_tag_entry       = walk_entry;
        o_tag_entry.state = LINE_I;
        o_vict_valid      = walk_needs_entry;
        o_vict.line       = {walk_entry.tag, i_line[SET_W-1:0]};
        o_vict.kind       = walk_kind;
        o_vict.walk       = 1'b1;
        o_vict_data       = walk_dirty;
        o_data_en         = walk_dirty;
        o_data_way        = i_walk_way;
      end
    end else if (i_walk_op && !i_flush && i_walk_set) begin
      o_walk_advance = 1'b1;
    end

    // Demand flush: invalidate the line if it is still a device-bias copy, a
    // dirty one with a device-memory write from any free writeback entry. Once
    // it has acted, whatever it found, the requests of the line are woken.
    if (i_walk_op && i_flush) begin
      if (i_hit && hit_entry.device && (hit_entry.state == LINE_M)) begin
        if (i_wbb_free && i_hit_read_ok) begin
          o_walk_advance    = 1'b1;
          o_tag_we          = 1'b1;
          o_tag_entry.state = LINE_I;
          o_vict_valid      = 1'b1;
          o_vict.line       = {hit_entry.tag, i_line[SET_W-1:0]};
          o_vict.kind       = VICT_DM_WRITE;
          o_vict_data       = 1'b1;
          o_data_en         = 1'b1;
        end
      end else if (i_hit && hit_entry.device) begin
        o_walk_advance    = 1'b1;
        o_tag_we          = 1'b1;
        o_tag_entry.state = LINE_I;
      end else begin
        o_walk_advance = 1'b1;
      end
      o_take_valid = o_walk_advance;
    end

    // Line walk: make E and M lines device-bias, take ownership of the rest
    if (i_walk_op && !i_flush && !i_walk_set) begin
      o_cmd.rd_op     = REQ_RD_OWN_NODATA;
      o_cmd.walk      = 1'b1;
      o_cmd.device    = 1'b0;
      o_cmd.to_device = 1'b0;
      o_cmd.port      = '0;
      o_cmd.slot      = '0;
      o_cmd.write     = 1'b0;
      o_cmd.strb      = '0;
      if (i_hit && hit_entry.state != LINE_S) begin
        o_walk_advance     = 1'b1;
        o_tag_we           = !hit_entry.device;
        o_tag_entry.device = 1'b1;
      end else if (mshr_hit) begin
        o_walk_advance = 1'b1;
      end else if (i_wbb.hit || i_own_wbb || !i_mshr_free || !i_walk_mshr_ok) begin
        o_walk_advance = 1'b0;
      end else begin
        o_walk_advance = 1'b1;
        o_cmd_valid    = 1'b1;
        o_cmd.upgrade  = i_hit;
        o_cmd.way      = i_hit ? i_hit_way : '0;
      end

      // Leave a line with a pending snoop as it is
      if (i_walk_snooped) begin
        o_walk_advance = 1'b0;
        o_tag_we       = 1'b0;
        o_cmd_valid    = 1'b0;
      end
    end

    // Port request, held while its region flips, hits included
    if (i_port_op && i_hold) begin
      o_res_valid     = 1'b1;
      o_res.wait_kind = WAIT_HOLD;
    end else if (i_port_op && (i_bias == BIAS_TO_HOST) && i_hit && hit_entry.device &&
                 own_flush) begin
      // Miss host-bias into the way of the clean device-bias copy, which is
      // dropped like a clean device-bias victim
      o_cmd_valid        = 1'b1;
      o_cmd.way          = i_hit_way;
      o_evt.miss[i_port] = 1'b1;
      o_touch            = 1'b1;
      o_tag_we           = 1'b1;
      o_tag_entry.state  = LINE_I;
      o_take_valid       = 1'b1;
      o_take_line        = i_line;
    end else if (i_port_op && (i_bias == BIAS_TO_HOST) && i_hit && hit_entry.device) begin
      // A dirty device-bias copy in a device-to-host region stays blocked: it
      // is flushed at once, and the request waits for its line
      o_res_valid     = 1'b1;
      o_res.wait_kind = WAIT_LINE;
      o_flush_req     = 1'b1;
    end else if (i_port_op) begin
      if (i_hit && !i_write) begin
        o_res_valid       = 1'b1;
        o_res.kind        = RES_READ;
        o_data_en         = 1'b1;
        o_touch           = 1'b1;
        o_evt.hit[i_port] = 1'b1;
      end else if (i_hit && hit_entry.state != LINE_S) begin
        // Write hit on E or M; a partial line is read, merged and written in C6
        o_res_valid       = 1'b1;
        o_res.kind        = RES_WRITE;
        o_data_en         = 1'b1;
        o_rmw             = !full_line || i_rmw_pending || !i_direct_write;
        o_data_we         = !o_rmw;
        o_touch           = 1'b1;
        o_evt.hit[i_port] = 1'b1;
        o_tag_entry.state = LINE_M;
        o_tag_we          = hit_entry.state == LINE_E;
      end else if (i_hit) begin
        // Write hit on S: upgrade into the same way
        if (mshr_hit) begin
          o_res_valid     = 1'b1;
          o_res.wait_kind = WAIT_MSHR;
          o_res.wait_key  = mshr_idx;
        end else if (!port_mshr_free) begin
          o_res_valid     = 1'b1;
          o_res.wait_kind = mshr_wait;
        end else begin
          o_cmd_valid        = 1'b1;
          o_cmd.way          = i_hit_way;
          o_cmd.upgrade      = 1'b1;
          o_evt.miss[i_port] = 1'b1;
        end
      end else if (i_fill_ahead && !i_own_mshr) begin
        // The line's MSHR is completing, and the line was taken since
        o_res_valid     = 1'b1;
        o_res.wait_kind = WAIT_NOW;
      end else if (mshr_hit) begin
        o_res_valid    = 1'b1;
        o_res.wait_key = mshr_idx;
        if (i_write) begin
          o_res.wait_kind = WAIT_MSHR;
        end else if (i_own_mshr) begin
          // Merge list state not yet visible in the lookup; look again
          o_res.wait_kind = WAIT_NOW;
        end else if (i_merge_blocked || i_mshr_walk) begin
          // A walker miss has no requester to merge behind
          o_res.wait_kind = WAIT_MSHR;
        end else begin
          o_res_valid        = 1'b0;
          o_cmd_valid        = 1'b1;
          o_cmd.op           = MCMD_MERGE;
          o_cmd.idx          = i_mshr_idx;
          o_evt.miss[i_port] = 1'b1;
        end
      end else if (i_wbb.hit || i_own_wbb) begin
        o_res_valid     = 1'b1;
        o_res.wait_kind = WAIT_WBB;
        o_res.wait_key  = MSHR_W'(i_own_wbb ? i_own_wbb_idx : i_wbb.idx);
      end else if (!port_mshr_free) begin
        o_res_valid     = 1'b1;
        o_res.wait_kind = mshr_wait;
      end else if (i_mask_moved) begin
        o_res_valid     = 1'b1;
        o_res.wait_kind = WAIT_NOW;
      end else if (!i_vic_found) begin
        o_res_valid     = 1'b1;
        o_res.wait_kind = WAIT_MSHR_ANY;
      end else if (vic_needs_entry && !port_wbb_free) begin
        o_res_valid     = 1'b1;
        o_res.wait_kind = wbb_wait;
      end else if (vic_dirty && !i_vic_read_ok) begin
        // The op ahead moved the victim off the way read for its data
        o_res_valid     = 1'b1;
        o_res.wait_kind = WAIT_NOW;
      end else begin
        // Miss: allocate, and the victim leaves now
        o_cmd_valid        = 1'b1;
        o_evt.miss[i_port] = 1'b1;
        o_touch            = 1'b1;
        o_tag_we           = vic_valid;
        o_tag_way          = i_vic_way;
        o_tag_entry        = vic_entry;
        o_tag_entry.state  = LINE_I;
        o_take_valid       = vic_valid && vic_entry.device;
        o_take_line        = {vic_entry.tag, i_line[SET_W-1:0]};
        o_vict_valid       = vic_needs_entry;
        o_vict_data        = vic_dirty;
        o_data_en          = vic_dirty;
        o_data_way         = i_vic_way;
      end
    end
  end

endmodule
