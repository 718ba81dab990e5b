// Directed cases of the event path against the serial rules: a close after an
// INDEX clear, and a replace reject whose replacement handle is taken again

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
  logic [SUR_SETS_W-1:0]      op_sets_p0;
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
  logic                       wot_ev_short_p4;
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
    .op_sets_p0         (op_sets_p0),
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
    .wot_ev_short_p4    (wot_ev_short_p4),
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

  `include "sur_hash_ref.svh"

  function automatic int toeplitz(logic [KEY_W-1:0] key, int sub, int width);
    return hash_ref(key, KEY_W, width, sub);
  endfunction

  // both sets of both keys of an order, as ingress sends them
  function automatic logic [SUR_SETS_W-1:0] order_sets(logic [SUR_OP_W-1:0] kind, logic [SUR_DESC_KEEP_W-1:0] desc);
    if (kind != SUR_OP_NEW && kind != SUR_OP_CANCEL && kind != SUR_OP_REPLACE)
      return '0;
    return order_sets_ref(4'd1, desc[SUR_D_CLORDID+:64], desc[SUR_D_ORIG_ID+:64]);
  endfunction

  function automatic void check_hash();
    if (!index_example_ok(13) || !index_example_ok(SET_W))
      $fatal(1, "the hash of the specification's example key is off at %0d sets", INDEX_SETS);
  endfunction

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
    op_sets_p0    = '0;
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
    op_sets_p0    = order_sets(kind, desc);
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

  // Launch in the next cycle and leave the launch bus set, for operations in
  // consecutive cycles. The caller clears it with idle() at a falling edge.
  task automatic launch(input logic [SUR_OP_W-1:0] kind, input logic [SUR_DESC_KEEP_W-1:0] desc);
    @(negedge clk);
    op_valid_p0   = 1'b1;
    op_kind_p0    = kind;
    op_session_p0 = 4'd1;
    op_desc_p0    = desc;
    op_sets_p0    = order_sets(kind, desc);
    ctl_table_p0  = '0;
    ctl_addr_p0   = '0;
  endtask

  function automatic logic [SUR_DESC_KEEP_W-1:0] event_desc(logic [7:0] kind, logic [31:0] token,
                                                              logic [31:0] word2, logic [31:0] leaves,
                                                              logic [31:0] quantity, logic [31:0] exec_id);
    logic [SUR_DESC_KEEP_W-1:0] desc = '0;
    desc[SUR_E_TYPE+:8]     = kind;
    desc[SUR_E_SESSION+:8]  = 8'd1;
    desc[SUR_E_TOKEN+:32]   = token;
    desc[SUR_E_TOKEN2+:32]  = word2;
    desc[SUR_E_LEAVES+:32]  = leaves;
    desc[SUR_E_PRICE+:64]   = 64'd1000;
    desc[SUR_E_FILL_QTY+:32] = quantity;
    desc[SUR_E_EXEC_ID+:32] = exec_id;
    return desc;
  endfunction

  function automatic logic [SUR_DESC_KEEP_W-1:0] swap_tokens(logic [SUR_DESC_KEEP_W-1:0] desc);
    logic [SUR_DESC_KEEP_W-1:0] swapped = desc;
    swapped[SUR_E_TOKEN+:32]  = desc[SUR_E_TOKEN2+:32];
    swapped[SUR_E_TOKEN2+:32] = desc[SUR_E_TOKEN+:32];
    return swapped;
  endfunction

  logic [SUR_REASON_W-1:0] reason;
  logic [SUR_TOKEN_W-1:0]  token;

  // answer of the last ORDER read
  logic [SUR_CTL_DATA_W-1:0] read_data;

  always @(posedge clk) if (wot_ctl_done) read_data <= wot_ctl_rdata;

  // sub-table and way that an order's record names
  task automatic index_place(input logic [SUR_TOKEN_W-1:0] order, output logic [2:0] place);
    run(SUR_OP_CTL_ORDER_READ, '0, SUR_TID_ORDER, SUR_CTL_ADDR_W'(order[SUR_HANDLE_W-1:0]), reason, token);
    place = read_data[SUR_ORD_INDEX_WAY+:3];
  endtask

  // close after an INDEX clear
  task automatic close_way();
    logic [63:0]            first_id;
    logic [63:0]            second_id;
    logic [63:0]            third_id;
    logic [SET_W-1:0]       bucket;
    logic [SUR_TOKEN_W-1:0] first_token;
    logic [SUR_TOKEN_W-1:0] second_token;
    logic [2:0]             place;

    // a second key in the first one's sub-table 0 bucket
    first_id  = 64'h0000_0000_0000_1000;
    bucket    = SET_W'(toeplitz({4'd1, first_id}, 0, SET_W));
    second_id = first_id;
    do begin
      second_id++;
    end while (toeplitz({4'd1, second_id}, 0, SET_W) != bucket);
    third_id = second_id;
    do begin
      third_id++;
    end while (toeplitz({4'd1, third_id}, 0, SET_W) != bucket);
    $display("ids %h, %h and %h share sub-table 0 set %0d", first_id, second_id, third_id, bucket);

    // the first order takes sub-table 0, way 0 of its empty bucket
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, first_id, 64'd0), '0, '0, reason, first_token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("first NEW: reason %02h", reason));

    // a double-bit error in that way, and the INDEX clear that rewrites it
    dut.u_index.gen_way[0].u_tbl.inject(int'(bucket), 3, 9);
    run(SUR_OP_CTL_CLEAR, '0, SUR_TID_INDEX, {1'b0, 2'b00, 13'(bucket)}, reason, token);

    // the second order, placed beside the way that the clear left taken
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, second_token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("second NEW: reason %02h", reason));
    index_place(second_token, place);
    if (place === 3'b000) fail("the second order took the way that the clear left taken");
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_DUPLICATE_ID)
      fail($sformatf("NEW with the second order's ID before the close: reason %02h", reason));

    // the exchange closes the first order
    run(SUR_OP_EV_CANCEL_ACK, event_desc(SUR_EV_CANCEL_ACK, first_token, first_id[31:0], 32'd0, 32'd0, 32'd77), '0,
        '0, reason, token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("CANCEL_ACK of the first order: reason %02h", reason));

    // the second order is still in the index: its cancel finds it and its ID is a duplicate
    run(SUR_OP_CANCEL, order_desc(SUR_MSG_CANCEL, 64'h0000_0000_0000_9999, second_id), '0, '0, reason, token);
    if (reason !== SUR_RSN_NONE)
      fail($sformatf("cancel of the second order: reason %02h, expected none", reason));
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, second_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_DUPLICATE_ID)
      fail($sformatf("NEW with the second order's ID: reason %02h, expected DUPLICATE_ID (%02h)", reason,
                     SUR_RSN_DUPLICATE_ID));

    // the close freed way 0, and the bucket's next order takes it
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, third_id, 64'd0), '0, '0, reason, token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("third NEW: reason %02h", reason));
    index_place(token, place);
    if (place !== 3'b000) fail($sformatf("third order in sub-table %0d way %0d, expected sub-table 0 way 0", place[2],
                                         place[1:0]));
  endtask

  // A replace reject whose replacement handle is taken again between its two
  // operations, by a replace of a newer order on the original's handle
  task automatic restore_generation();
    logic [63:0]                original_id = 64'h2000;
    logic [63:0]                replacement_id = 64'h2001;
    logic [63:0]                newer_id = 64'h2002;
    logic [SUR_TOKEN_W-1:0]     original;
    logic [SUR_TOKEN_W-1:0]     replacement;
    logic [SUR_TOKEN_W-1:0]     newer;
    logic [SUR_DESC_KEEP_W-1:0] reject;
    logic [SUR_REASON_W-1:0]    seen [0:2];

    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, original_id, 64'd0), '0, '0, reason, original);
    run(SUR_OP_REPLACE, order_desc(SUR_MSG_REPLACE, replacement_id, original_id), '0, '0, reason, replacement);
    if (reason !== SUR_RSN_NONE) fail($sformatf("REPLACE: reason %02h", reason));

    // the original fills in full before the exchange takes the replace
    run(SUR_OP_EV_FILL, event_desc(SUR_EV_FILL, original, original_id[31:0], 32'd0, 32'd100, 32'd501), '0, '0,
        reason, token);
    if (reason !== SUR_RSN_NONE) fail($sformatf("FILL of the original: reason %02h", reason));

    // every other handle in use, the newer order on the original's handle last
    for (int i = 0; i < ORDERS - 2; i++)
      run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, 64'h3000 + i, 64'd0), '0, '0, reason, token);
    run(SUR_OP_NEW, order_desc(SUR_MSG_NEW, newer_id, 64'd0), '0, '0, reason, newer);
    if (reason !== SUR_RSN_NONE || newer[SUR_HANDLE_W-1:0] !== original[SUR_HANDLE_W-1:0])
      fail($sformatf("newer order: reason %02h token %08h, expected the original's handle", reason, newer));

    // reject of the replacement, a replace of the newer order, then the restore
    reject = event_desc(SUR_EV_REPLACE_REJ, replacement, original, 32'd0, replacement_id[31:0], 32'd502);
    launch(SUR_OP_EV_REPL_REJECT, reject);
    launch(SUR_OP_REPLACE, order_desc(SUR_MSG_REPLACE, 64'h2003, newer_id));
    launch(SUR_OP_EV_REPL_RESTORE, swap_tokens(reject));
    @(negedge clk);
    idle();
    repeat (SUR_P_DECIDE - 3) @(negedge clk);
    for (int i = 0; i < 3; i++) begin
      seen[i] = wot_reason_p10;
      if (i == 2) token = wot_token_p11;
      @(negedge clk);
    end
    repeat (GAP) @(negedge clk);
    if (seen[0] !== SUR_RSN_NONE) fail($sformatf("REPLACE_REJECT: reason %02h", seen[0]));
    if (seen[1] !== SUR_RSN_NONE || token[SUR_HANDLE_W-1:0] !== replacement[SUR_HANDLE_W-1:0])
      fail($sformatf("replace of the newer order: reason %02h token %08h, expected the replacement's handle",
                     seen[1], token));

    // the newer order is still waiting for its replace
    run(SUR_OP_CANCEL, order_desc(SUR_MSG_CANCEL, 64'h2004, newer_id), '0, '0, reason, token);
    if (reason !== SUR_RSN_ORDER_CLOSING)
      fail($sformatf("cancel of the newer order: reason %02h, expected ORDER_CLOSING (%02h)", reason,
                     SUR_RSN_ORDER_CLOSING));
  endtask

  string scenario;

  initial begin
    check_hash();
    idle();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (wot_init_done === 1'b1);
    repeat (4) @(negedge clk);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "close_way";
    case (scenario)
      "close_way":          close_way();
      "restore_generation": restore_generation();
      default:              $fatal(1, "unknown scenario %s", scenario);
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #1_000_000;
    $fatal(1, "time-out");
  end

endmodule
