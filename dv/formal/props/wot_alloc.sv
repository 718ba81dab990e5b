// sur_wot_alloc never gives out a handle that a live order owns
module wot_alloc_proof #(
  parameter int ORDERS = 2
) (
  input logic        clk,
  input logic        rst_n,
  input logic        take,
  input logic        give,
  input logic [31:0] give_token,
  input logic        scrub_en,
  input logic        scrub_hold
);

  localparam int CW = $clog2(ORDERS + 1);

  logic          spare_valid, scrub_lap, err_valid, err_double, err_scrub;
  logic [31:0]   spare_token;
  logic [CW-1:0] free_count;
  logic [15:0]   err_addr;

  sur_wot_alloc #(.ORDERS(ORDERS)) dut (
    .clk(clk), .rst_n(rst_n), .take(take), .give(give), .give_token(give_token),
    .spare_valid(spare_valid), .spare_token(spare_token), .free_count(free_count), .scrub_en(scrub_en),
    .scrub_hold(scrub_hold), .scrub_lap(scrub_lap), .err_valid(err_valid), .err_double(err_double),
    .err_addr(err_addr), .err_scrub(err_scrub)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // handles owned by live orders
  localparam int HW = $clog2(ORDERS);
  logic [ORDERS-1:0] live;
  logic [HW-1:0]     taken, given;

  assign taken = spare_token[HW-1:0];
  assign given = give_token[HW-1:0];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) live <= '0;
    else begin
      if (give) live[given] <= 1'b0;
      if (take) live[taken] <= 1'b1;
    end

  // Commit takes only the spare, and only the owner of a handle closes it.
  // The allocator passes tokens through whole, so closes give handles with
  // generation zero.
  always_comb begin
    assume (!take || spare_valid);
    assume (give_token[31:HW] == '0);
    assume (!give || live[given] && !(take && taken == given));
  end

  always_comb
    if (started) begin
      assert (!take || spare_token[31:HW] == '0 && !live[taken]);
    end

endmodule
