// Reference model self-test

module rdc_ref_selftest;
  import rdc_ref_pkg::*;

  localparam time CYCLE = 10;

  rdc_ref model;
  int passed;
  int failed;

  // Line addresses used below
  localparam logic [45:0] LINE_A = 46'h100;
  localparam logic [45:0] LINE_B = 46'h204;
  localparam logic [45:0] LINE_C = 46'h308;
  localparam logic [45:0] LINE_D = 46'h40C;
  localparam logic [45:0] LINE_E = 46'h510;

  function automatic logic [511:0] pattern(input int seed);
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = 32'(seed * 32'h0101_0101 + i);
    return value;
  endfunction

  function automatic logic [51:0] byte_addr(input logic [45:0] line);
    return {line, 6'b0};
  endfunction

  task automatic tick(input int cycles = 1);
    repeat (cycles) #CYCLE;
  endtask

  // Compare the errors raised by one step with the count expected
  task automatic expect_errors(input string name, input int unsigned errors_at_start,
                               input int unsigned expected);
    int unsigned seen = model.error_count - errors_at_start;
    if (seen == expected) begin
      passed++;
      $display("selftest: %s ok", name);
    end else begin
      failed++;
      $display("selftest: %s FAILED (%0d errors, expected %0d; last: %s)", name, seen,
               expected, model.last_error);
    end
  endtask

  // Bring the host-bias line into the device with a speculative delivery
  task automatic read_miss(input int port, input logic [45:0] line, input logic [7:0] tag,
                           input logic [5:0] spec_id, input logic [511:0] data, input int go_kind);
    model.axi_ar(port, 1, byte_addr(line), 8'd0, 3'd6, 2'd1);
    tick();
    model.host_rd_req(go_kind == REF_GO_M ? REF_RD_OWN : REF_RD_SHARED, line, tag);
    tick(3);
    model.host_data(tag, data);
    tick(2);
    model.axi_r(port, 1, data, 2'd0, 1'b1, {1'b1, spec_id});
    tick(2);
    model.host_go(tag, go_kind);
    tick();
    model.spec_event(port, spec_id, 1'b0);
    tick();
  endtask

  initial begin
    int unsigned errors_at_start;
    logic [511:0] old_value;
    logic [511:0] new_value;
    int unsigned hits[REF_PORTS];
    int unsigned misses[REF_PORTS];

    model = new();
    model.quiet = 1;
    model.reset_begin();
    tick(2);
    model.reset_end();
    model.mem_init(byte_addr(LINE_A), pattern(1));
    model.mem_init(byte_addr(LINE_B), pattern(2));
    model.mem_init(byte_addr(LINE_C), pattern(3));
    model.mem_init(byte_addr(LINE_D), pattern(4));
    model.mem_init(byte_addr(LINE_E), pattern(5));
    tick();

    // Miss, speculative delivery and commit
    errors_at_start = model.error_count;
    read_miss(0, LINE_A, 8'h01, 5, pattern(1), REF_GO_S);
    model.axi_ar(1, 2, byte_addr(LINE_A), 8'd0, 3'd6, 2'd1);
    tick(6);
    model.axi_r(1, 2, pattern(1), 2'd0, 1'b1, 7'd0);
    expect_errors("read miss, commit and hit", errors_at_start, 0);

    // Commit of a value the line never held
    errors_at_start = model.error_count;
    model.axi_ar(2, 3, byte_addr(LINE_A), 8'd0, 3'd6, 2'd1);
    tick(6);
    model.axi_r(2, 3, pattern(9), 2'd0, 1'b1, 7'd0);
    expect_errors("stale hit data is caught", errors_at_start, 1);

    // Commit in the cycle of its beat, which left after GO
    errors_at_start = model.error_count;
    model.axi_ar(3, 4, byte_addr(LINE_E), 8'd0, 3'd6, 2'd1);
    tick();
    model.host_rd_req(REF_RD_SHARED, LINE_E, 8'h0D);
    tick(3);
    model.host_data(8'h0D, pattern(5));
    tick(2);
    model.host_go(8'h0D, REF_GO_S);
    tick(2);
    model.axi_r(3, 4, pattern(5), 2'd0, 1'b1, 7'h41);
    model.spec_event(3, 6'd1, 1'b0);
    tick();
    expect_errors("sideband event in the beat's cycle", errors_at_start, 1);

    // SnpInv between data and GO, host writes, resend
    errors_at_start = model.error_count;
    old_value = pattern(2);
    new_value = pattern(12);
    model.axi_ar(1, 5, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    tick();
    model.host_rd_req(REF_RD_SHARED, LINE_B, 8'h02);
    tick(2);
    model.host_data(8'h02, old_value);
    tick(2);
    model.axi_r(1, 5, old_value, 2'd0, 1'b1, 7'h47);
    model.snoop(REF_SNP_INV, LINE_B, 8'h10);
    tick(2);
    model.snoop_rsp(REF_RSP_I, 8'h10, '0);
    tick();
    model.host_write(byte_addr(LINE_B), new_value, '1);
    tick();
    model.host_go(8'h02, REF_GO_E);
    tick();
    model.spec_event(1, 6'd7, 1'b1);
    model.host_ev_req(REF_CLEAN_EVICT, LINE_B, '0);
    tick();
    model.axi_ar(1, 5, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    model.host_rd_req(REF_RD_SHARED, LINE_B, 8'h02);
    tick(2);
    model.host_data(8'h02, new_value);
    model.host_go(8'h02, REF_GO_S);
    tick(3);
    model.axi_r(1, 5, new_value, 2'd0, 1'b1, 7'd0);
    expect_errors("poison, CleanEvict and resend", errors_at_start, 0);

    // Committing the poisoned delivery is caught
    errors_at_start = model.error_count;
    model.axi_ar(0, 6, byte_addr(LINE_C), 8'd0, 3'd6, 2'd1);
    tick();
    model.host_rd_req(REF_RD_SHARED, LINE_C, 8'h03);
    tick();
    model.host_data(8'h03, pattern(3));
    tick();
    model.axi_r(0, 6, pattern(3), 2'd0, 1'b1, 7'h49);
    model.snoop(REF_SNP_INV, LINE_C, 8'h11);
    tick();
    model.snoop_rsp(REF_RSP_I, 8'h11, '0);
    model.host_go(8'h03, REF_GO_S);
    tick();
    model.spec_event(0, 6'd9, 1'b0);
    tick();
    expect_errors("commit of a poisoned delivery", errors_at_start, 1);

    // Resend after GO-S on a poisoned attempt
    errors_at_start = model.error_count;
    model.host_rd_req(REF_RD_SHARED, LINE_C, 8'h03);
    tick();
    model.host_data(8'h03, pattern(3));
    model.host_go(8'h03, REF_GO_E);
    tick();
    expect_errors("resend after a poisoned GO-S", errors_at_start, 0);

    // Write hit on E, then the dirty line leaves
    errors_at_start = model.error_count;
    new_value = pattern(33);
    model.axi_aw(2, 7, byte_addr(LINE_C), 8'd0, 3'd6, 2'd1);
    model.axi_w(2, new_value, '1, 1'b1);
    tick(4);
    model.axi_b(2, 7, 2'd0);
    tick();
    model.host_ev_req(REF_DIRTY_EVICT, LINE_C, new_value);
    tick();
    expect_errors("write hit and DirtyEvict", errors_at_start, 0);

    // A stale DirtyEvict and a request for an owned line
    errors_at_start = model.error_count;
    read_miss(3, LINE_D, 8'h04, 11, pattern(4), REF_GO_E);
    model.axi_aw(3, 8, byte_addr(LINE_D), 8'd0, 3'd6, 2'd1);
    model.axi_w(3, pattern(44), 64'hFF, 1'b1);
    tick(4);
    model.axi_b(3, 8, 2'd0);
    tick();
    model.host_ev_req(REF_DIRTY_EVICT, LINE_D, pattern(4));
    tick();
    expect_errors("stale DirtyEvict", errors_at_start, 1);

    errors_at_start = model.error_count;
    new_value = pattern(4);
    new_value[63:0] = pattern(44)[63:0];
    read_miss(3, LINE_D, 8'h04, 11, new_value, REF_GO_E);
    model.host_rd_req(REF_RD_OWN, LINE_D, 8'h05);
    tick();
    expect_errors("request for a line held in E", errors_at_start, 1);

    // Snoop table on a line granted in M
    errors_at_start = model.error_count;
    read_miss(0, LINE_A + 46'h40, 8'h06, 12, pattern(50), REF_GO_M);
    model.snoop(REF_SNP_DATA, LINE_A + 46'h40, 8'h12);
    tick(3);
    model.snoop_rsp(REF_RSP_FWD_M, 8'h12, pattern(50));
    tick();
    model.snoop(REF_SNP_INV, LINE_A + 46'h40, 8'h13);
    tick(3);
    model.snoop_rsp(REF_RSP_I, 8'h13, '0);
    tick();
    expect_errors("SnpData on M, SnpInv on S", errors_at_start, 0);

    errors_at_start = model.error_count;
    read_miss(0, LINE_A + 46'h80, 8'h07, 13, pattern(51), REF_GO_M);
    model.snoop(REF_SNP_CUR, LINE_A + 46'h80, 8'h14);
    tick(3);
    model.snoop_rsp(REF_RSP_S, 8'h14, '0);
    tick();
    expect_errors("RspS for a line held in M", errors_at_start, 1);

    // Snoop held behind an accepted evict
    errors_at_start = model.error_count;
    model.snoop(REF_SNP_CUR, LINE_A + 46'h80, 8'h15);
    tick();
    model.snoop_rsp(REF_RSP_FWD_M, 8'h15, pattern(51));
    tick();
    model.host_ev_present(REF_CLEAN_EVICT, LINE_A + 46'h80);
    model.host_ev_req(REF_CLEAN_EVICT, LINE_A + 46'h80, '0);
    tick();
    expect_errors("SnpCur turns a dirty evict clean", errors_at_start, 0);

    errors_at_start = model.error_count;
    read_miss(1, LINE_A + 46'hC0, 8'h0A, 14, pattern(52), REF_GO_E);
    model.snoop(REF_SNP_INV, LINE_A + 46'hC0, 8'h16);
    tick();
    model.host_ev_req(REF_CLEAN_EVICT, LINE_A + 46'hC0, '0);
    tick();
    model.snoop_rsp(REF_RSP_I, 8'h16, '0);
    tick();
    expect_errors("snoop answered after the evict", errors_at_start, 0);

    // Request presented behind an unanswered snoop
    errors_at_start = model.error_count;
    model.snoop(REF_SNP_DATA, LINE_A + 46'hC0, 8'h17);
    tick();
    model.host_rd_present(REF_RD_SHARED, LINE_A + 46'hC0, 8'h0A);
    tick();
    model.snoop_rsp(REF_RSP_I, 8'h17, '0);
    model.host_rd_req(REF_RD_SHARED, LINE_A + 46'hC0, 8'h0A);
    tick();
    model.host_data(8'h0A, pattern(52));
    model.host_go(8'h0A, REF_GO_M);
    tick();
    expect_errors("request behind a snoop, GO-M for RdShared", errors_at_start, 1);

    // Commit of a delivery answered by GO-Retry
    errors_at_start = model.error_count;
    model.axi_ar(2, 12, byte_addr(LINE_D + 46'h40), 8'd0, 3'd6, 2'd1);
    tick();
    model.host_rd_req(REF_RD_SHARED, LINE_D + 46'h40, 8'h0B);
    tick();
    model.host_data(8'h0B, pattern(90));
    tick();
    model.axi_r(2, 12, pattern(90), 2'd0, 1'b1, 7'h50);
    model.host_go(8'h0B, REF_GO_RETRY);
    tick();
    model.spec_event(2, 6'h10, 1'b0);
    tick();
    expect_errors("commit after GO-Retry", errors_at_start, 1);

    // Dirty data lost by a snoop and a write done without ownership
    errors_at_start = model.error_count;
    read_miss(2, LINE_D + 46'h80, 8'h0C, 17, pattern(91), REF_GO_E);
    model.axi_aw(2, 13, byte_addr(LINE_D + 46'h80), 8'd0, 3'd6, 2'd1);
    model.axi_w(2, pattern(92), '1, 1'b1);
    tick(3);
    model.axi_b(2, 13, 2'd0);
    tick();
    model.snoop(REF_SNP_INV, LINE_D + 46'h80, 8'h18);
    tick(2);
    model.snoop_rsp(REF_RSP_I, 8'h18, '0);
    tick();
    model.axi_aw(2, 14, byte_addr(LINE_D + 46'hC0), 8'd0, 3'd6, 2'd1);
    model.axi_w(2, pattern(93), '1, 1'b1);
    tick(3);
    model.axi_b(2, 14, 2'd0);
    tick();
    expect_errors("RspI for a dirty line, write without GO", errors_at_start, 2);

    // Concurrent writes from two ports
    errors_at_start = model.error_count;
    model.axi_aw(0, 9, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    model.axi_aw(1, 9, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    model.axi_w(0, pattern(60), '1, 1'b1);
    model.axi_w(1, pattern(61), '1, 1'b1);
    tick();
    model.host_rd_req(REF_RD_OWN_NODATA, LINE_B, 8'h08);
    tick(2);
    model.host_go(8'h08, REF_GO_E);
    tick(2);
    model.axi_ar(2, 9, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    model.axi_b(0, 9, 2'd0);
    tick();
    model.axi_b(1, 9, 2'd0);
    tick(4);
    model.axi_r(2, 9, pattern(60), 2'd0, 1'b1, 7'd0);
    tick();
    model.axi_ar(2, 9, byte_addr(LINE_B), 8'd0, 3'd6, 2'd1);
    tick(6);
    model.axi_r(2, 9, pattern(61), 2'd0, 1'b1, 7'd0);
    expect_errors("concurrent writes, either order", errors_at_start, 0);

    // Unsupported bursts
    errors_at_start = model.error_count;
    model.axi_ar(3, 10, byte_addr(LINE_A), 8'd1, 3'd6, 2'd0);
    model.axi_aw(3, 10, byte_addr(LINE_A), 8'd2, 3'd6, 2'd2);
    tick();
    model.axi_r(3, 10, '0, 2'd2, 1'b0, 7'd0);
    model.axi_w(3, pattern(70), '1, 1'b0);
    tick();
    model.axi_r(3, 10, '0, 2'd2, 1'b1, 7'd0);
    model.axi_w(3, pattern(70), '1, 1'b0);
    tick();
    model.axi_w(3, pattern(70), '1, 1'b1);
    tick();
    model.axi_b(3, 10, 2'd0);
    tick();
    expect_errors("unsupported bursts, OKAY on WRAP x3", errors_at_start, 1);

    // Registers and a device-bias region
    errors_at_start = model.error_count;
    model.apb_read('h000, 32'h5244_4348, 1'b0);
    model.apb_read('h00C, 32'h1, 1'b0);
    model.apb_read('h020, 32'hFFFF, 1'b0);
    model.apb_read('h0FC, 32'h0, 1'b1);
    model.apb_write('h014, 32'h0, 4'hF, 1'b0);
    model.apb_write('h100, 32'h4, 4'hF, 1'b0);
    model.apb_write('h050, 32'h1, 4'hF, 1'b0);
    tick(3);
    model.apb_read('h100, 32'h4, 1'b0);
    model.apb_read('h060, 32'h0, 1'b0);
    expect_errors("registers and a direct bias write", errors_at_start, 0);

    errors_at_start = model.error_count;
    model.host_rd_req(REF_RD_SHARED, 46'h8010, 8'h09);
    tick();
    expect_errors("host request for a device-bias line", errors_at_start, 1);

    // Device-bias write-back that fails every try
    errors_at_start = model.error_count;
    model.dm_ar(32'h01, byte_addr(46'h8020));
    tick(3);
    model.dm_r(32'h01, pattern(80), 2'd0);
    tick();
    model.axi_aw(0, 11, byte_addr(46'h8020), 8'd0, 3'd6, 2'd1);
    model.axi_w(0, pattern(81), '1, 1'b1);
    tick(3);
    model.axi_b(0, 11, 2'd0);
    tick();
    for (int i = 0; i <= REF_DM_WRITE_RETRIES; i++) begin
      model.dm_aw(32'h40, byte_addr(46'h8020));
      model.dm_w(pattern(81), '1, 1'b1);
      tick(3);
      model.dm_b(32'h40, 2'd2);
      tick();
    end
    model.apb_read('h060, 32'h8, 1'b0);
    model.apb_read('h064, 32'h0020_0800, 1'b0);
    model.axi_ar(0, 11, byte_addr(46'h8020), 8'd0, 3'd6, 2'd1);
    model.dm_ar(32'h01, byte_addr(46'h8020));
    tick(3);
    model.dm_r(32'h01, pattern(80), 2'd0);
    tick(3);
    model.axi_r(0, 11, pattern(80), 2'd0, 1'b1, 7'd0);
    tick();
    expect_errors("dropped device-memory write", errors_at_start, 0);

    // Counters and the end-of-test check
    errors_at_start = model.error_count;
    hits = '{1, 0, 2, 0};
    misses = '{6, 5, 6, 4};
    model.check_counters(hits, misses, 1, 1);
    model.check_end(1'b0);
    expect_errors("counters and end of test", errors_at_start, 1);

    $display("selftest: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("FAIL rdc_ref_selftest: %0d of %0d cases", failed, passed + failed);
    end else begin
      $display("PASS rdc_ref_selftest: %0d cases", passed);
    end
    $finish;
  end

endmodule
