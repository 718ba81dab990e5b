// Verdict counters per reason code, and the event alarm counters
//
// Every counter is a register, so a software read or clear never waits for
// the counts, which can arrive in every cycle. Each counter has its own
// saturating incrementer, so the reason of a count only picks the enable and
// never passes a 64-way mux on its way to an adder. A clear in the cycle of a
// count of the same counter leaves that count.
module sur_csr_count (
  clk,
  rst_n,
  count_valid,
  count_reason,
  clear,
  clear_index,
  read_index,
  read_value,
  alarm_valid,
  alarm_code,
  alarm_clear,
  alarm_clear_index,
  alarm_read_index,
  alarm_value
);

  `include "sur_defs.vh"

  localparam VERDICTS = 64;
  localparam VERDICT_INDEX_W = 6;
  localparam ALARMS = 8;
  localparam ALARM_INDEX_W = 3;

  input clk;
  input rst_n;
  input count_valid;
  input [SUR_REASON_W-1:0] count_reason;
  input clear;
  input [VERDICT_INDEX_W-1:0] clear_index;
  input [VERDICT_INDEX_W-1:0] read_index;
  output [31:0] read_value;
  input alarm_valid;
  input [SUR_REASON_W-1:0] alarm_code;
  input alarm_clear;
  input [ALARM_INDEX_W-1:0] alarm_clear_index;
  input [ALARM_INDEX_W-1:0] alarm_read_index;
  output [31:0] alarm_value;

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Verdict counters

  reg [31:0] verdict_counts[0:VERDICTS-1];

  wire count_verdict;
  wire [VERDICT_INDEX_W-1:0] count_index;

  // Codes from 0x40 up are no verdict reasons and are not counted here.
  assign count_verdict = count_valid && (count_reason < VERDICTS);
  assign count_index   = count_reason[VERDICT_INDEX_W-1:0];

  integer verdict;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (verdict = 0; verdict < VERDICTS; verdict = verdict + 1) verdict_counts[verdict] <= 32'd0;
    end else begin
      for (verdict = 0; verdict < VERDICTS; verdict = verdict + 1) begin
        if (clear && clear_index == verdict[VERDICT_INDEX_W-1:0])
          verdict_counts[verdict] <= {31'd0, count_verdict && count_index == verdict[VERDICT_INDEX_W-1:0]};
        else if (count_verdict && count_index == verdict[VERDICT_INDEX_W-1:0] && verdict_counts[verdict] != COUNT_MAX)
          verdict_counts[verdict] <= verdict_counts[verdict] + 32'd1;
      end
    end
  end

  assign read_value = verdict_counts[read_index];

  // ---------------------------------------------------------------------------
  // Event alarm counters

  reg [31:0] alarm_counts[0:ALARMS-1];

  wire alarm_counted;
  wire [ALARM_INDEX_W-1:0] alarm_index;

  assign alarm_counted = alarm_valid && (alarm_code >= SUR_RSN_EV_GARBAGE) && (alarm_code <= SUR_RSN_EV_OVERFILL);
  assign alarm_index   = alarm_code[ALARM_INDEX_W-1:0];

  integer alarm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (alarm = 0; alarm < ALARMS; alarm = alarm + 1) alarm_counts[alarm] <= 32'd0;
    end else begin
      for (alarm = 0; alarm < ALARMS; alarm = alarm + 1) begin
        if (alarm_clear && alarm_clear_index == alarm[ALARM_INDEX_W-1:0])
          alarm_counts[alarm] <= {31'd0, alarm_counted && alarm_index == alarm[ALARM_INDEX_W-1:0]};
        else if (alarm_counted && alarm_index == alarm[ALARM_INDEX_W-1:0] && alarm_counts[alarm] != COUNT_MAX)
          alarm_counts[alarm] <= alarm_counts[alarm] + 32'd1;
      end
    end
  end

  assign alarm_value = alarm_counts[alarm_read_index];

endmodule
