// ECC reports and scrub lap of the wash matcher
//
// The operation findings of the words an operation uses are formed at P10 from
// the read flags, in a fixed order: the tags of sub-table 0 (or of the sub-table
// a WASH read or clear names), the tags of sub-table 1, the payload word and the
// WASH_LOC word. They are registered and enter the report queue at P11 with the
// scrub findings, one per word: the tag word of each sub-table, the payload word
// of each sub-table and the WASH_LOC word. The scrub lap pulses once every
// table has finished a walk since the previous pulse.
module sur_wsh_ecc (
  clk,
  rst_n,
  order10,
  read10,
  used10,
  handle_ok10,
  ctl_sub10,
  set0_10,
  set1_10,
  handle10,
  tag_single10,
  tag_double10,
  pay_used10,
  pay_single10,
  pay_double10,
  pay_sub10,
  pay_set10,
  loc_single10,
  loc_double10,
  tag_lap,
  tag_err_valid,
  tag_err_double,
  tag_err_set,
  pay_lap,
  pay_err_valid,
  pay_err_double,
  pay_err_addr,
  loc_lap,
  loc_err_valid,
  loc_err_double,
  loc_err_addr,
  scrub_hold,
  stall,
  wsh_scrub_lap,
  wsh_ecc_valid,
  wsh_ecc_double,
  wsh_ecc_table,
  wsh_ecc_addr
);

  `include "sur_defs.vh"

  parameter WASH_SETS = 4096;
  parameter ORDERS = 32768;

  localparam SET_W = $clog2(WASH_SETS);
  localparam HANDLE_AW = $clog2(ORDERS);
  localparam WAYS = SUR_WASH_WAYS;
  localparam WAY_W = SUR_WASH_WAY_W;
  localparam TAGS = 2 * WAYS;
  localparam PAYS = 4;
  localparam WORDS = 2;
  localparam PAY_AW = SET_W + WAY_W;
  localparam ADDR_PAD_W = 15 - SET_W;
  localparam HANDLE_PAD_W = 16 - HANDLE_AW;

  // report queue
  localparam SOURCES = 4;
  localparam SCRUBS = 2 * WORDS + 1;
  localparam STALL_LEVEL = 4;
  localparam SCRUB_LEVEL = 2;
  // The findings register holds one more operation's findings behind the stall.
  localparam REGISTERED = 1;
  // The tag and payload findings leave the scrub pipeline of their tables
  // without a hold, so the scrubs taken before the hold shows still arrive.
  localparam SCRUB_FLIGHT = 4;
  localparam ROOM = STALL_LEVEL + SOURCES * (SUR_TBL_LATE + 1 + REGISTERED) + SCRUB_LEVEL + (2 + SCRUB_FLIGHT) * SCRUBS;
  localparam LAPS = TAGS + PAYS + 1;
  localparam DEPTH = 1 << $clog2(ROOM);

  input clk;
  input rst_n;
  input order10;
  input read10;
  input used10;
  input handle_ok10;
  input ctl_sub10;
  input [SET_W-1:0] set0_10;
  input [SET_W-1:0] set1_10;
  input [SUR_HANDLE_W-1:0] handle10;
  input [TAGS-1:0] tag_single10;
  input [TAGS-1:0] tag_double10;
  input pay_used10;
  input pay_single10;
  input pay_double10;
  input pay_sub10;
  input [SET_W-1:0] pay_set10;
  input loc_single10;
  input loc_double10;
  input [TAGS-1:0] tag_lap;
  input [WORDS-1:0] tag_err_valid;
  input [WORDS-1:0] tag_err_double;
  input [WORDS*SET_W-1:0] tag_err_set;
  input [PAYS-1:0] pay_lap;
  input [WORDS-1:0] pay_err_valid;
  input [WORDS-1:0] pay_err_double;
  // the way bits of a payload address are not part of a report address
  /* verilator lint_off UNUSEDSIGNAL */
  input [WORDS*PAY_AW-1:0] pay_err_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input loc_lap;
  input loc_err_valid;
  input loc_err_double;
  input [HANDLE_AW-1:0] loc_err_addr;
  output scrub_hold;
  output stall;
  output wsh_scrub_lap;
  output wsh_ecc_valid;
  output wsh_ecc_double;
  output [SUR_TID_W-1:0] wsh_ecc_table;
  output [15:0] wsh_ecc_addr;

  // report address: sub-table in bit 15, set from bit 0
  function [15:0] wash_addr;
    input sub;
    input [SET_W-1:0] set;
    wash_addr = {sub, {ADDR_PAD_W{1'b0}}, set};
  endfunction

  function [SUR_ER_W-1:0] report;
    input double;
    input [SUR_TID_W-1:0] table_id;
    input [15:0] address;
    report = {address, table_id, double};
  endfunction

  wire [SOURCES-1:0] op_valid;
  wire [SOURCES-1:0] op_double;
  wire [SOURCES*SUR_ER_W-1:0] op_data;
  reg [SOURCES-1:0] op_valid_q;
  reg [SOURCES*SUR_ER_W-1:0] op_data_q;
  wire [SCRUBS-1:0] scrub_valid;
  wire [SCRUBS*SUR_ER_W-1:0] scrub_data;
  wire [LAPS-1:0] laps;
  wire [SUR_ER_W-1:0] out_data;
  wire queue_lost;
  wire unused_all_seen;

  genvar g;

  // operation findings. A WASH read or clear uses the tag word of its whole
  // set, as an order does.
  wire [TAGS-1:0] read_ways = {{WAYS{ctl_sub10}}, {WAYS{~ctl_sub10}}};
  wire [TAGS-1:0] tag_any10 = tag_single10 | tag_double10;

  assign op_valid[0] = (order10 & (|tag_any10[WAYS-1:0])) | (read10 & (|(tag_any10 & read_ways)));
  assign op_double[0] = (order10 & (|tag_double10[WAYS-1:0])) | (read10 & (|(tag_double10 & read_ways)));
  assign op_data[0+:SUR_ER_W] = report(op_double[0], SUR_TID_WASH, wash_addr(read10 & ctl_sub10, set0_10));

  assign op_valid[1] = order10 & (|tag_any10[TAGS-1:WAYS]);
  assign op_double[1] = order10 & (|tag_double10[TAGS-1:WAYS]);
  assign op_data[SUR_ER_W+:SUR_ER_W] = report(op_double[1], SUR_TID_WASH, wash_addr(1'b1, set1_10));

  assign op_valid[2] = pay_used10 & (pay_single10 | pay_double10);
  assign op_double[2] = pay_used10 & pay_double10;
  assign op_data[2*SUR_ER_W+:SUR_ER_W] = report(op_double[2], SUR_TID_WASH, wash_addr(pay_sub10, pay_set10));

  assign op_valid[3] = used10 & handle_ok10 & (loc_single10 | loc_double10);
  assign op_double[3] = used10 & handle_ok10 & loc_double10;
  assign op_data[3*SUR_ER_W+:SUR_ER_W] = report(op_double[3], SUR_TID_WASH_LOC, {1'b0, handle10});

  // The event flags of sur_wot arrive late at P10, so the findings are
  // registered before the queue's slot count and write decode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_valid_q <= {SOURCES{1'b0}};
    else op_valid_q <= op_valid;
  end

  always @(posedge clk) begin
    op_data_q <= op_data;
  end

  // scrub findings: tag words, payload words, WASH_LOC
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : gen_tag_scrub
      localparam SUB = g;
      localparam [0:0] SUB_CODE = SUB[0];
      assign scrub_data[g*SUR_ER_W+:SUR_ER_W] = report(
          tag_err_double[g], SUR_TID_WASH, wash_addr(SUB_CODE, tag_err_set[g*SET_W+:SET_W])
      );
    end
    for (g = 0; g < WORDS; g = g + 1) begin : gen_pay_scrub
      localparam SUB = g;
      localparam [0:0] SUB_CODE = SUB[0];
      assign scrub_data[(WORDS+g)*SUR_ER_W+:SUR_ER_W] = report(
          pay_err_double[g], SUR_TID_WASH, wash_addr(SUB_CODE, pay_err_addr[g*PAY_AW+WAY_W+:SET_W])
      );
    end
  endgenerate

  assign scrub_data[(SCRUBS-1)*SUR_ER_W+:SUR_ER_W] = report(
      loc_err_double, SUR_TID_WASH_LOC, {{HANDLE_PAD_W{1'b0}}, loc_err_addr}
  );
  assign scrub_valid = {loc_err_valid, pay_err_valid, tag_err_valid};

  sur_ecc_q #(
      .SOURCES    (SOURCES),
      .SCRUBS     (SCRUBS),
      .DEPTH      (DEPTH),
      .STALL_LEVEL(STALL_LEVEL),
      .SCRUB_LEVEL(SCRUB_LEVEL)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (op_valid_q),
      .push_data (op_data_q),
      .scrub_push(scrub_valid),
      .scrub_data(scrub_data),
      .scrub_hold(scrub_hold),
      .out_valid (wsh_ecc_valid),
      .out_data  (out_data),
      .stall     (stall),
      .lost      (queue_lost)
  );

  // The lost pulse is for the bound checker only.
  wire unused_lost = queue_lost;

  assign wsh_ecc_double = out_data[SUR_ER_DOUBLE];
  assign wsh_ecc_table  = out_data[SUR_ER_TABLE+:SUR_TID_W];
  assign wsh_ecc_addr   = out_data[SUR_ER_ADDR+:16];

  // scrub lap, a flag per table
  assign laps           = {loc_lap, pay_lap, tag_lap};

  sur_lap_join #(
      .WIDTH(LAPS)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  (laps),
      .all_seen(unused_all_seen),
      .lap_out (wsh_scrub_lap)
  );

endmodule
