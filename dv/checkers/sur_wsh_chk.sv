// Assertions of the wash matcher

module sur_wsh_chk #(
  parameter SET_W = 12,
  parameter FOC_W = 16
) (
  input        clk,
  input        rst_n,
  input        op_valid_p0,
  input  [4:0] op_kind_p0,
  input        wsh_init_done,
  input        wsh_fail_p10,
  input  [7:0] wsh_reason_p10,
  input        wsh_cancel_p10,
  input  [1:0] policy10,
  input        wsh_ctl_done,
  input  [3:0] wsh_ctl_status,
  input        bus_tag_we,
  input        bus_pay_we,
  input        bus_loc_we,
  input        tag_rd_en,
  input [SET_W-1:0] tag_rd_set0,
  input [SET_W-1:0] tag_rd_set1,
  input [1:0]  pay_rd_en,
  input [FOC_W-1:0] p5_focus,
  input        sweep_busy,
  input        cmd11,
  input [3:0]  found_valid,
  input [3:0]  found_double,
  input        pay_rd_valid,
  input [FOC_W-1:0] pay_rd_place,
  input        pay_rd_single,
  input        pay_rd_double,
  input        pay_used10,
  input        pay_found10,
  input        pay_found_double10,
  input [15:0] pay_found_addr10,
  input        pay_dbe9,
  input        pay_dbe10,
  input        pay_wr_en,
  input [FOC_W-1:0] pay_wr_focus
);

  localparam [4:0] OP_NEW     = 5'd1;
  localparam [4:0] OP_REPLACE = 5'd3;
  localparam [4:0] OP_EV_ACK  = 5'd8;

  wire order_p0 = op_valid_p0 && (op_kind_p0 == OP_NEW || op_kind_p0 == OP_REPLACE);

  // launch rules the unit relies on
  a_order_spacing: assume property (@(posedge clk) disable iff (!rst_n)
    order_p0 |=> !order_p0);

  a_launch_after_init: assume property (@(posedge clk) disable iff (!rst_n)
    op_valid_p0 |-> wsh_init_done);

  // reasons
  a_fail_reason: assert property (@(posedge clk) disable iff (!rst_n)
    wsh_fail_p10 == (wsh_reason_p10 != 8'h00));

  a_reason_range: assert property (@(posedge clk) disable iff (!rst_n)
    wsh_fail_p10 |-> (wsh_reason_p10 == 8'h10) || (wsh_reason_p10 >= 8'h2E && wsh_reason_p10 <= 8'h32));

  a_cancel_reason: assert property (@(posedge clk) disable iff (!rst_n)
    wsh_cancel_p10 |-> (wsh_reason_p10 == 8'h31) || (wsh_reason_p10 == 8'h32));

  // cancels go with WASH_RETRY under CANCEL_OLD and with WASH_CROSS under BOTH only
  a_cancel_policy: assert property (@(posedge clk) disable iff (!rst_n)
    wsh_cancel_p10 |-> (wsh_reason_p10 == 8'h32 && policy10 == 2'd1) || (wsh_reason_p10 == 8'h31 && policy10 == 2'd2));

  // The tag and payload read addresses come from logic, not registers, in the
  // cycle of the read.
  a_tag_addr_known: assert property (@(posedge clk) disable iff (!rst_n)
    tag_rd_en |-> !$isunknown({tag_rd_set0, tag_rd_set1}));

  a_pay_addr_known: assert property (@(posedge clk) disable iff (!rst_n)
    (|pay_rd_en) |-> !$isunknown(p5_focus));

  a_pay_one_sub: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(pay_rd_en) && $onehot0(pay_rd_en));

  // commit
  a_writes_after_init: assert property (@(posedge clk) disable iff (!rst_n)
    (bus_tag_we || bus_pay_we || bus_loc_we) |-> wsh_init_done);

  a_read_status: assert property (@(posedge clk) disable iff (!rst_n)
    wsh_ctl_done && wsh_ctl_status[3] |-> wsh_ctl_status[1:0] == 2'b00);

  // Status of a WASH command or a retire against its findings, one a word,
  // which reach the report queue in the same cycle. A word that a write
  // replaced after the read still gives what the read found.
  wire [3:0] found_single = found_valid & ~found_double;

  a_status_only_commands: assert property (@(posedge clk) disable iff (!rst_n)
    !cmd11 |-> wsh_ctl_status[1:0] == 2'b00);

  a_status_double_found: assert property (@(posedge clk) disable iff (!rst_n)
    cmd11 && wsh_ctl_status[0] |-> |(found_valid & found_double));

  a_status_single_found: assert property (@(posedge clk) disable iff (!rst_n)
    cmd11 && wsh_ctl_status[1] |-> |found_valid);

  a_status_findings: assert property (@(posedge clk) disable iff (!rst_n)
    cmd11 |-> wsh_ctl_status[1:0] == {|found_single, |(found_valid & found_double)});

  // payload reads from their data at P8 to P10, and the writes since each read
  reg [1:0]         read_on;
  reg [3:0]         read_kind;
  reg [2*FOC_W-1:0] read_place;
  reg [4:0]         wr_on;
  reg [5*FOC_W-1:0] wr_place;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_on <= '0;
      wr_on   <= '0;
    end else begin
      read_on <= {read_on[0], pay_rd_valid};
      wr_on   <= {wr_on[3:0], pay_wr_en};
    end
  end

  always @(posedge clk) begin
    read_kind  <= {read_kind[1:0], pay_rd_double, pay_rd_single};
    read_place <= {read_place[FOC_W-1:0], pay_rd_place};
    wr_place   <= {wr_place[4*FOC_W-1:0], pay_wr_focus};
  end

  wire [FOC_W-1:0] place9 = read_place[0 +: FOC_W];
  wire [FOC_W-1:0] place10 = read_place[FOC_W +: FOC_W];
  wire [15:0] place10_addr = {place10[FOC_W-1], {(16 - (FOC_W - 3)) {1'b0}}, place10[FOC_W-2:3]};

  // a write that hit the place read, from the cycle of the read (P5) on
  logic overtaken9;
  logic overtaken10;

  always_comb begin
    overtaken9  = 1'b0;
    overtaken10 = pay_wr_en && pay_wr_focus == place10;
    for (int i = 0; i <= 4; i++) begin
      if (i <= 3 && wr_on[i] && wr_place[i*FOC_W +: FOC_W] == place9) overtaken9 = 1'b1;
      if (wr_on[i] && wr_place[i*FOC_W +: FOC_W] == place10) overtaken10 = 1'b1;
    end
  end

  // Every read counts what it found at the place read, also when a write
  // replaced the word or the operation lost the place.
  a_pay_counted: assert property (@(posedge clk) disable iff (!rst_n)
    pay_used10 |-> pay_found10 == (read_on[1] && |read_kind[3:2]));

  a_pay_counted_as_read: assert property (@(posedge clk) disable iff (!rst_n)
    pay_found10 |-> pay_found_double10 == read_kind[3] && pay_found_addr10 == place10_addr);

  a_pay_only_used: assert property (@(posedge clk) disable iff (!rst_n)
    !pay_used10 |-> !pay_found10);

  // A double that a write ahead replaced decides nothing.
  a_pay_dbe9_read: assert property (@(posedge clk) disable iff (!rst_n)
    pay_dbe9 |-> read_on[0] && read_kind[1] && !overtaken9);

  a_pay_dbe10_read: assert property (@(posedge clk) disable iff (!rst_n)
    pay_dbe10 |-> read_on[1] && read_kind[3] && !overtaken10);

  // Only ingress operations launch while a cleared set is swept. Events,
  // WASH reads and retires would find the old payload words.
  a_sweep_ingress_only: assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy && op_valid_p0 |-> op_kind_p0 < OP_EV_ACK);

endmodule

module sur_wsh_decide_chk #(
  parameter WORD_W   = 3296,
  parameter CANCEL_W = 592
) (
  input        clk,
  input        rst_n,
  input        insert11,
  input        mark11,
  input        free11,
  input [31:0] w11_ins,
  input [31:0] w11_mark,
  input [31:0] w11_hold,
  input [31:0] pending11,
  input        bus_loc_we,
  input        bus_pay_we,
  input        commit_retire,
  input        clear11,
  input        bus_tag_we,
  input        bus_tag_any,
  input        bus_pay_any,
  input [WORD_W-1:0] bus_pay_word,
  input        commit_sell,
  input        commit_short,
  input [15:0] cancel_mask,
  input [CANCEL_W-1:0] cancel_slots
);

`include "sur_defs.vh"

  localparam SIDE_SLOTS = SUR_WASH_SLOTS;

  function automatic logic [2*SIDE_SLOTS-1:0] short_bits(logic [WORD_W-1:0] word);
    for (int i = 0; i < 2 * SIDE_SLOTS; i++)
      short_bits[i] = word[i*SUR_WS_W+SUR_WS_SHORT];
  endfunction

  function automatic logic [SIDE_SLOTS-1:0] cancel_short_bits(logic [CANCEL_W-1:0] slots);
    for (int i = 0; i < SIDE_SLOTS; i++)
      cancel_short_bits[i] = slots[i*SUR_GC_W+SUR_GC_SHORT];
  endfunction

  wire [2*SIDE_SLOTS-1:0] bus_short = short_bits(bus_pay_word);

  // short sales rest on the sell side only, and an insert gives its slot the order's short bit
  a_short_sell_side: assert property (@(posedge clk) disable iff (!rst_n)
    bus_pay_we |-> bus_short[SIDE_SLOTS-1:0] == '0);

  a_short_insert: assert property (@(posedge clk) disable iff (!rst_n)
    insert11 |-> ((bus_short & w11_ins) != '0) == commit_short);

  // a gate cancel of a short sale comes only from a crossing buy
  a_cancel_short_buy: assert property (@(posedge clk) disable iff (!rst_n)
    (cancel_mask & cancel_short_bits(cancel_slots)) != '0 |-> !commit_sell);

  // an insert writes the WASH_LOC word with its slot, a retire writes it alone
  a_loc_with_payload: assert property (@(posedge clk) disable iff (!rst_n)
    bus_loc_we && !commit_retire |-> bus_pay_we);

  a_clear_alone: assert property (@(posedge clk) disable iff (!rst_n)
    clear11 |-> !insert11 && !mark11 && !free11 && !commit_retire);

  // a clear writes an empty tag and an empty payload word
  a_clear_empty: assert property (@(posedge clk) disable iff (!rst_n)
    clear11 |-> bus_tag_we && !bus_tag_any && bus_pay_we && !bus_pay_any);

  a_commit_or_mark: assert property (@(posedge clk) disable iff (!rst_n)
    !(insert11 && mark11));

  a_one_slot: assert property (@(posedge clk) disable iff (!rst_n)
    insert11 |-> $onehot(w11_ins));

  a_mark_unmarked: assert property (@(posedge clk) disable iff (!rst_n)
    (w11_mark & pending11) == 32'd0);

  a_one_close: assert property (@(posedge clk) disable iff (!rst_n)
    free11 |-> $onehot0(w11_hold));

endmodule

module sur_wsh_ecc_chk (
  input clk,
  input rst_n,
  input queue_lost
);

  // every finding of the unit finds room in its report queue
  a_no_loss: assert property (@(posedge clk) disable iff (!rst_n)
    !queue_lost);

endmodule

// The ways of a tag sub-table walk as one: every result of the sub-table comes
// in one cycle and names one set, and the word is single or double, not both.
module sur_wsh_tags_chk #(
  parameter SET_W = 12,
  parameter WAYS  = 8
) (
  input                      clk,
  input                      rst_n,
  input [2*WAYS-1:0]         result_valid,
  input [2*WAYS*SET_W-1:0]   result_set,
  input [1:0]                join_walk,
  input [2*WAYS-1:0]         scrub_ready,
  input [1:0]                word_single,
  input [1:0]                word_double
);

  for (genvar s = 0; s < 2; s++) begin : gen_sub
    wire [WAYS-1:0] valid = result_valid[s*WAYS +: WAYS];

    a_results_together: assert property (@(posedge clk) disable iff (!rst_n)
      valid == '0 || valid == '1);

    a_join_all_ready: assert property (@(posedge clk) disable iff (!rst_n)
      join_walk[s] == (&scrub_ready[s*WAYS +: WAYS]));

    a_word_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
      !(word_single[s] && word_double[s]));

    for (genvar w = 1; w < WAYS; w++) begin : gen_way
      a_result_same_set: assert property (@(posedge clk) disable iff (!rst_n)
        valid[0] |-> result_set[(s*WAYS+w)*SET_W +: SET_W] == result_set[s*WAYS*SET_W +: SET_W]);
    end
  end

endmodule

// The payload halves of a sub-table share every read, write and write-back, so
// their walks stay in step without a join.
module sur_wsh_pay_chk #(
  parameter AW = 15
) (
  input              clk,
  input              rst_n,
  input [3:0]        scrub_ready,
  input [4*AW-1:0]   result_addr,
  input [3:0]        result_single,
  input [3:0]        result_double,
  input [1:0]        scrub_err_valid
);

  for (genvar s = 0; s < 2; s++) begin : gen_sub
    a_halves_ready: assert property (@(posedge clk) disable iff (!rst_n)
      scrub_ready[2*s] == scrub_ready[2*s+1]);

    a_halves_address: assert property (@(posedge clk) disable iff (!rst_n)
      result_addr[2*s*AW +: AW] == result_addr[(2*s+1)*AW +: AW]);

    a_one_finding: assert property (@(posedge clk) disable iff (!rst_n)
      scrub_err_valid[s] == |{result_single[2*s +: 2], result_double[2*s +: 2]});
  end

endmodule

bind sur_wsh sur_wsh_chk #(
  .SET_W(SET_W),
  .FOC_W(FOC_W)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid_p0(op_valid_p0),
  .op_kind_p0(op_kind_p0),
  .wsh_init_done(wsh_init_done),
  .wsh_fail_p10(wsh_fail_p10),
  .wsh_reason_p10(wsh_reason_p10),
  .wsh_cancel_p10(wsh_cancel_p10),
  .policy10(op10[OP_POLICY +: SUR_POLICY_W]),
  .wsh_ctl_done(wsh_ctl_done),
  .wsh_ctl_status(wsh_ctl_status),
  .bus_tag_we(bus_tag_we),
  .bus_pay_we(bus_pay_we),
  .bus_loc_we(bus_loc_we),
  .tag_rd_en(tag_rd_en),
  .tag_rd_set0(tag_rd_set0),
  .tag_rd_set1(tag_rd_set1),
  .pay_rd_en(pay_rd_en),
  .p5_focus(p5_focus),
  .sweep_busy(|sweep_ways),
  .cmd11(cmd11),
  .found_valid(u_ecc.op_valid_q),
  .found_double({u_ecc.op_data_q[3*SUR_ER_W+SUR_ER_DOUBLE], u_ecc.op_data_q[2*SUR_ER_W+SUR_ER_DOUBLE],
                 u_ecc.op_data_q[SUR_ER_W+SUR_ER_DOUBLE], u_ecc.op_data_q[SUR_ER_DOUBLE]}),
  .pay_rd_valid(pay_rd_valid),
  .pay_rd_place(pay_rd_place),
  .pay_rd_single(pay_rd_single),
  .pay_rd_double(pay_rd_double),
  .pay_used10(u_ecc.pay_used10),
  .pay_found10(u_ecc.op_valid[2]),
  .pay_found_double10(u_ecc.op_double[2]),
  .pay_found_addr10(u_ecc.op_data[2*SUR_ER_W+SUR_ER_ADDR +: 16]),
  .pay_dbe9(pw_dbe9),
  .pay_dbe10(pw_dbe10),
  .pay_wr_en(pay_wr_en),
  .pay_wr_focus(pay_wr_focus)
);

bind sur_wsh_decide sur_wsh_decide_chk #(
  .WORD_W  (WORD_W),
  .CANCEL_W(SIDE_SLOTS * SUR_GC_W)
) u_decide_chk (
  .clk(clk),
  .rst_n(rst_n),
  .insert11(insert11),
  .mark11(mark11),
  .free11(free11),
  .w11_ins(w11_ins),
  .w11_mark(w11_mark),
  .w11_hold(w11_hold),
  .pending11(pending11),
  .bus_loc_we(bus_loc_we),
  .bus_pay_we(bus_pay_we),
  .commit_retire(commit_retire),
  .clear11(clear11),
  .bus_tag_we(bus_tag_we),
  .bus_tag_any(|bus_tag_word),
  .bus_pay_any(|bus_pay_word),
  .bus_pay_word(bus_pay_word),
  .commit_sell(commit_sell),
  .commit_short(commit_short),
  .cancel_mask(wsh_cancel_mask_p11),
  .cancel_slots(wsh_cancel_slots_p11)
);

bind sur_wsh_ecc sur_wsh_ecc_chk u_ecc_chk (
  .clk(clk),
  .rst_n(rst_n),
  .queue_lost(queue_lost)
);

bind sur_wsh_tags sur_wsh_tags_chk #(
  .SET_W(SET_W),
  .WAYS(WAYS)
) u_tags_chk (
  .clk(clk),
  .rst_n(rst_n),
  .result_valid(result_valid),
  .result_set(result_set),
  .join_walk(join_walk),
  .scrub_ready(scrub_ready),
  .word_single(word_single),
  .word_double(word_double)
);

bind sur_wsh_pay sur_wsh_pay_chk #(
  .AW(AW)
) u_pay_chk (
  .clk(clk),
  .rst_n(rst_n),
  .scrub_ready(scrub_ready),
  .result_addr(result_addr),
  .result_single(result_single),
  .result_double(result_double),
  .scrub_err_valid(scrub_err_valid)
);
