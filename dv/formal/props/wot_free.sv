// sur_wot_free gives out only tokens that it holds, each once per push, and
// drops none
module wot_free_proof #(
  parameter int DEPTH = 2
) (
  input logic        clk,
  input logic        rst_n,
  input logic        push,
  input logic [31:0] push_token,
  input logic        pop,
  input logic        scrub_en,
  input logic        scrub_hold
);

  logic        head_valid, drop, scrub_lap, err_valid, err_double, err_scrub;
  logic [31:0] head_token;
  logic [1:0]  head_count;
  logic [15:0] err_addr;

  sur_wot_free #(.DEPTH(DEPTH)) dut (
    .clk(clk), .rst_n(rst_n), .push(push), .push_token(push_token), .pop(pop), .head_valid(head_valid),
    .head_token(head_token), .head_count(head_count), .drop(drop), .scrub_en(scrub_en),
    .scrub_hold(scrub_hold), .scrub_lap(scrub_lap), .err_valid(err_valid), .err_double(err_double),
    .err_addr(err_addr), .err_scrub(err_scrub)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // Tokens held by the list. The list treats every token bit alike, so we let
  // tokens differ in their low bit only.
  int         held;
  logic [1:0] listed;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      held   <= 0;
      listed <= '0;
    end else begin
      held <= held + push - pop;
      if (pop) listed[head_token[0]] <= 1'b0;
      if (push) listed[push_token[0]] <= 1'b1;
    end

  // The allocator pops only a valid head, pushes only into room, and pushes
  // a token only while the list does not hold it.
  always_comb begin
    assume (push_token[31:1] == '0);
    assume (!pop || head_valid);
    assume (!push || held < DEPTH || pop);
    assume (!push || !listed[push_token[0]] || pop && head_token == push_token);
  end

  always_comb
    if (started) begin
      assert (!head_valid || head_token[31:1] == '0 && listed[head_token[0]]);
      assert (!drop);
      assert (held >= 0 && held <= DEPTH);
    end

endmodule
