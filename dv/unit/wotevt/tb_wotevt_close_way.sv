// A close after an INDEX clear must leave the way's new owner in the index

module tb_wotevt_close_way;

`include "sur_defs.vh"

  localparam int ORDERS     = 16;
  localparam int INDEX_SETS = 16;
  localparam int SET_W      = $clog2(INDEX_SETS);
  localparam int KEY_W      = SUR_SESSION_W + SUR_CLORDID_W;
  localparam int GAP        = 16;

  logic                       clk;
  logic                       rst_n;
  logic                       op_valid_p0;
  logic [SUR_OP_W-1:0]        op_kind_p0;
  logic [SUR_SESSION_W-1:0]   op_session_p0;
  logic [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  logic [SUR_TID_W-1:0]       ctl_table_p0;
  logic [SUR_CTL_ADDR_W-1:0]  ctl_addr_p0;
  logic [SUR_CTL_DATA_W-1:0]  ctl_data_p0;
  logic [SUR_NOTIONAL_W-1:0]  ari_notional_p9;
  logic [SUR_PRICE_W-1:0]     ari_price_p9;
  logic                       vdt_commit_p11;
  logic [SUR_TOKEN_W-1:0]     wot_token_p11;
  logic [SUR_TOKEN_W-1:0]     wot_orig_token_p11;
  logic                       wot_fail_p10;
  logic [SUR_REASON_W-1:0]    wot_reason_p10;
  logic [31:0]                wot_detail_p10;
  logic                       wot_used_p10;
  logic                       wot_dbe_p10;
  logic                       wot_close_p10;
  logic                       wot_unmark_p10;
  logic                       wot_ev_valid_p4;
  logic [15:0]                wot_ev_account_p4;
  logic [15:0]                wot_ev_symbol_p4;
  logic                       wot_ev_sell_p4;
  logic [63:0]                wot_ev_amount_p9;
  logic [1:0]                 wot_ev_close_p9;
  logic [63:0]                wot_ev_leaves_p9;
  logic [127:0]               wot_ev_reserved_p9;
  logic                       wot_stall;
  logic                       wot_scrub_lap;
  logic                       wot_init_done;
  logic                       wot_ctl_done;
  logic [SUR_CTL_DATA_W-1:0]  wot_ctl_rdata;
  logic [3:0]                 wot_ctl_status;
  logic                       wot_ecc_valid;
  logic                       wot_ecc_double;
  logic [SUR_TID_W-1:0]       wot_ecc_table;
  logic [15:0]                wot_ecc_addr;

  sur_wot #(
    .ORDERS     (ORDERS),
    .INDEX_SETS (INDEX_SETS)
  ) dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .op_valid_p0        (op_valid_p0),
    .op_kind_p0         (op_kind_p0),
    .op_session_p0      (op_session_p0),
    .op_desc_p0         (op_desc_p0),
    .ctl_table_p0       (ctl_table_p0),
    .ctl_addr_p0        (ctl_addr_p0),
    .ctl_data_p0        (ctl_data_p0),
    .csr_scrub_en       (1'b0),
    .ari_notional_p9    (ari_notional_p9),
    .ari_price_p9       (ari_price_p9),
    .vdt_commit_p11     (vdt_commit_p11),
    .wot_token_p11      (wot_token_p11),
    .wot_orig_token_p11 (wot_orig_token_p11),
    .wot_fail_p10       (wot_fail_p10),
    .wot_reason_p10     (wot_reason_p10),
    .wot_detail_p10     (wot_detail_p10),
    .wot_used_p10       (wot_used_p10),
    .wot_dbe_p10        (wot_dbe_p10),
    .wot_close_p10      (wot_close_p10),
    .wot_unmark_p10     (wot_unmark_p10),
    .wot_ev_valid_p4    (wot_ev_valid_p4),
    .wot_ev_account_p4  (wot_ev_account_p4),
    .wot_ev_symbol_p4   (wot_ev_symbol_p4),
    .wot_ev_sell_p4     (wot_ev_sell_p4),
    .wot_ev_amount_p9   (wot_ev_amount_p9),
    .wot_ev_close_p9    (wot_ev_close_p9),
    .wot_ev_leaves_p9   (wot_ev_leaves_p9),
    .wot_ev_reserved_p9 (wot_ev_reserved_p9),
    .wot_stall          (wot_stall),
    .wot_scrub_lap      (wot_scrub_lap),
    .wot_init_done      (wot_init_done),
    .wot_ctl_done       (wot_ctl_done),
    .wot_ctl_rdata      (wot_ctl_rdata),
    .wot_ctl_status     (wot_ctl_status),
    .wot_ecc_valid      (wot_ecc_valid),
    .wot_ecc_double     (wot_ecc_double),
    .wot_ecc_table      (wot_ecc_table),
    .wot_ecc_addr       (wot_ecc_addr)
  );

  // key to bucket, the same hash as the unit's
  logic [KEY_W-1:0] probe_key;
  logic [SET_W-1:0] probe_set0;
  logic [SET_W-1:0] probe_set1;

  sur_wot_hash #(
    .KEY_W (KEY_W),
    .SET_W (SET_W)
  ) u_probe (
    .key  (probe_key),
    .set0 (probe_set0),
    .set1 (probe_set1)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // what sur_vdt would commit: every operation that passes in sur_wot
  logic [SUR_P_COMMIT:1] stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid    <= '0;
      vdt_commit_p11 <= 1'b0;
    end else begin
      stage_valid    <= {stage_valid[SUR_P_COMMIT-1:1], op_valid_p0};
      vdt_commit_p11 <= stage_valid[SUR_P_DECIDE] && !wot_fail_p10;
    end
  end

  assign ari_price_p9    = 64'd1000;
  assign ari_notional_p9 = 64'd100_000;

  int errors = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic idle();
    op_valid_p0   = 1'b0;
    op_kind_p0    = SUR_OP_NONE;
    op_session_p0 = '0;
    op_desc_p0    = '0;
    ctl_table_p0  = '0;
    ctl_addr_p0   = '0;
    ctl_data_p0   = '0;
  endtask

  function automatic logic [SUR_DESC_KEEP_W-1:0] order_desc(logic [7:0] message, logic [63:0] client_id,
                                                              logic [63:0] orig_id);
    logic [SUR_DESC_KEEP_W-1:0] desc = '0;
    desc[SUR_D_MSG+:8]         = message;
    desc[SUR_D_SIDE+:8]        = SUR_SIDE_BUY;
    desc[SUR_D_ORD_TYPE+:8]    = SUR_ORD_LIMIT;
    desc[SUR_D_ACCOUNT+:16]    = 16'd7;
    desc[SUR_D_SYMBOL+:16]     = 16'd11;
    desc[SUR_D_QTY+:32]        = 32'd100;
    desc[SUR_D_PRICE+:64]      = 64'd1000;
    desc[SUR_D_CLORDID+:64]    = client_id;
    desc[SUR_D_ORIG_ID+:64]    = orig_id;
    return desc;
  endfunction

  // Launch one operation, hold the table command fields until it is done,
  // and return its reason at P10 and its token at P11.
  task automatic run(input logic [SUR_OP_W-1:0] kind, input logic [SUR_DESC_KEEP_W-1:0] desc,
                     input logic [SUR_TID_W-1:0] table_id, input logic [SUR_CTL_ADDR_W-1:0] address,
                     output logic [SUR_REASON_W-1:0] reason, output logic [SUR_TOKEN_W-1:0] token);
    @(negedge clk);
    op_valid_p0   = 1'b1;
    op_kind_p0    = kind;
    op_session_p0 = 4'd1;
    op_desc_p0    = desc;
    ctl_table_p0  = table_id;
    ctl_addr_p0   = address;
    @(negedge clk);
    op_valid_p0 = 1'b0;
    op_kind_p0  = SUR_OP_NONE;
    repeat (SUR_P_DECIDE - 1) @(negedge clk);
    reason = wot_reason_p10;
    @(negedge clk);
    token = wot_token_p11;
    repeat (GAP) @(negedge clk);
    idle();
  endtask

  logic [63:0]             first_id;
  logic [63:0]             second_id;
  logic [SET_W-1:0]        bucket;
  logic [SUR_REASON_W-1:0] reason;
  logic [SUR_TOKEN_W-1:0]  first_token;
  logic [SUR_TOKEN_W-1:0]  token;
  logic [255:0]            beat;

  initial begin
    idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (wot_init_done === 1'b1);
    repeat (4) @(negedge clk);

    // a second key in the first one's sub-table 0 bucket
    first_id  = 64'h0000_0000_0000_1000;
    probe_key = {4'd1, first_id};
    #1;
    bucket    = probe_set0;
    second_id = first_id;
    do begin
      second_id++;
      probe_key = {4'd1, second_id};
      #1;
    end while (probe_set0 != bucket);
    $display("first id %h and second id %h share sub-table 0 set %0d", first_id, second_id, bucket);

    // the first order takes sub-table 0, way 0 of its empty bucket
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, first_id, 64'd0), '0, '0, reason, first_token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("first NEW: reason %02h", reason));

    // a double-bit error in that way, and the INDEX clear that empties it
    dut.u_index.gen_way[0].u_tbl.inject(int'(bucket), 3, 9);
    run(SUR_OP_CTL_CLEAR, '0, SUR_TID_INDEX, {1'b0, 2'b00, 13'(bucket)}, reason, token);

    // the second order takes the emptied way
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("second NEW: reason %02h", reason));
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_DUPLICATE_ID)
      fail($sformatf("NEW with the second order's ID before the close: reason %02h", reason));

    // the exchange closes the first order
    beat                          = '0;
    beat[SUR_E_TYPE+:8]           = SUR_EV_CANCEL_ACK;
    beat[SUR_E_SESSION+:8]        = 8'd1;
    beat[SUR_E_TOKEN+:32]         = first_token;
    beat[SUR_E_CLORDID_LO+:32]    = first_id[31:0];
    beat[SUR_E_LEAVES+:32]        = 32'd0;
    beat[SUR_E_EXEC_ID+:32]       = 32'd77;
    run(SUR_OP_EV_CANCEL_ACK, {{(SUR_DESC_KEEP_W - 256) {1'b0}}, beat}, '0, '0, reason, token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("CANCEL_ACK of the first order: reason %02h", reason));

    // the second order is still in the index: its cancel finds it and its ID is a duplicate
    run(SUR_OP_CANCEL, order_desc(SUR_MSG_CANCEL, 64'h0000_0000_0000_9999, second_id), '0, '0, reason, token);
    if (reason !== SUR_RSN_NONE)
      fail($sformatf("cancel of the second order: reason %02h, expected none", reason));
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_DUPLICATE_ID)
      fail($sformatf("NEW with the second order's ID: reason %02h, expected DUPLICATE_ID (%02h)", reason,
                     SUR_RSN_DUPLICATE_ID));

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #1_000_000;
    $fatal(1, "time-out");
  end

endmodule
