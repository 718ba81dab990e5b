// Handle allocator
//
// Fresh handles come from a counter in increasing order. Once it has run out,
// handles come from the free list in the order the closes freed them, each
// with the generation the close gave it. The next token always waits in the
// spare register, so an allocation at commit takes it without a lookup. A
// token that the free list drops for a double-bit error leaves the free count.
module sur_wot_alloc (
  clk,
  rst_n,
  take,
  give,
  give_token,
  spare_valid,
  spare_token,
  free_count,
  scrub_en,
  scrub_hold,
  scrub_lap,
  err_valid,
  err_double,
  err_addr,
  err_scrub
);

  `include "sur_defs.vh"

  parameter ORDERS = 32768;

  localparam CW = $clog2(ORDERS + 1);
  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [CW-1:0] ORDERS_COUNT = ORDERS_WORD[CW-1:0];
  localparam [CW-1:0] COUNT_ONE = 1;

  input clk;
  input rst_n;
  input take;
  input give;
  input [SUR_TOKEN_W-1:0] give_token;
  output spare_valid;
  output [SUR_TOKEN_W-1:0] spare_token;
  output [CW-1:0] free_count;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output err_valid;
  output err_double;
  output [15:0] err_addr;
  output err_scrub;

  reg  [             CW-1:0] fresh_next;
  reg                        spare_valid_q;
  reg  [    SUR_TOKEN_W-1:0] spare_token_q;
  reg  [             CW-1:0] free_count_q;

  wire                       spare_open;
  wire                       fresh_left;
  wire                       from_fresh;
  wire                       from_list;
  wire                       from_give;
  wire                       list_push;
  wire                       list_head_valid;
  wire [    SUR_TOKEN_W-1:0] list_head;
  wire                       list_drop;
  wire [                1:0] list_ready;
  wire                       fresh_more;
  wire                       ready_two;
  wire                       ready_one;
  // the counter widened to a handle, upper bits always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUR_HANDLE_W+CW-1:0] fresh_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   SUR_HANDLE_W-1:0] fresh_handle;

  // Refill order: counter, then free list, then a handle freed this cycle.
  // The list head is missing while tokens are stored only after a drop, and a
  // freed handle then goes ahead of them, because commit counts it as free.
  assign spare_open   = ~spare_valid_q | take;
  assign fresh_left   = (fresh_next != ORDERS_COUNT);
  assign from_fresh   = spare_open & fresh_left;
  assign from_list    = spare_open & ~fresh_left & list_head_valid;
  assign from_give    = spare_open & ~fresh_left & ~list_head_valid & give;
  assign list_push    = give & ~from_give;
  assign fresh_wide   = {{SUR_HANDLE_W{1'b0}}, fresh_next};
  assign fresh_handle = fresh_wide[SUR_HANDLE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next    <= {CW{1'b0}};
      spare_valid_q <= 1'b0;
      spare_token_q <= {SUR_TOKEN_W{1'b0}};
    end else begin
      if (from_fresh) begin
        fresh_next    <= fresh_next + COUNT_ONE;
        spare_valid_q <= 1'b1;
        spare_token_q <= {{SUR_GEN_W{1'b0}}, fresh_handle};
      end else if (from_list) begin
        spare_valid_q <= 1'b1;
        spare_token_q <= list_head;
      end else if (from_give) begin
        spare_valid_q <= 1'b1;
        spare_token_q <= give_token;
      end else if (take) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  // free handles, including the spare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= ORDERS_COUNT;
    end else if (give || take || list_drop) begin
      free_count_q <= free_count_q + {{(CW - 1) {1'b0}}, give} - {{(CW - 1) {1'b0}}, take}
          - {{(CW - 1) {1'b0}}, list_drop};
    end
  end

  sur_wot_free #(
      .DEPTH(ORDERS)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (list_push),
      .push_token(give_token),
      .pop       (from_list),
      .head_valid(list_head_valid),
      .head_token(list_head),
      .head_count(list_ready),
      .drop      (list_drop),
      .scrub_en  (scrub_en),
      .scrub_hold(scrub_hold),
      .scrub_lap (scrub_lap),
      .err_valid (err_valid),
      .err_double(err_double),
      .err_addr  (err_addr),
      .err_scrub (err_scrub)
  );

  // The count also holds tokens that the free list has not read ahead yet,
  // and a double-bit error can still drop them. While fewer than two tokens
  // wait in registers or the counter we give only those, so an order that
  // sees a free handle at P9 always finds it in the spare.
  assign fresh_more = (fresh_next < ORDERS_COUNT - COUNT_ONE);
  assign ready_two   = fresh_more | (list_ready == 2'd2) | ((fresh_left | spare_valid_q) & (list_ready != 2'd0))
                     | (fresh_left & spare_valid_q);
  assign ready_one = fresh_left | spare_valid_q | (list_ready != 2'd0);

  assign spare_valid = spare_valid_q;
  assign spare_token = spare_token_q;
  assign free_count = ready_two ? free_count_q : {{(CW - 1) {1'b0}}, ready_one};

endmodule
