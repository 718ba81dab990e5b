// Handle allocator
//
// Fresh handles come from a counter in increasing order. Once it has run out,
// handles come from the recycle queue in the order the closes freed them, each
// with the generation the close gave it. The next token always waits in the
// spare register, so an allocation at commit takes it without a lookup.
module sur_wot_alloc (
  clk,
  rst_n,
  take,
  give,
  give_token,
  spare_valid,
  spare_token,
  free_count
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

  reg  [             CW-1:0] fresh_next;
  reg                        spare_valid_q;
  reg  [    SUR_TOKEN_W-1:0] spare_token_q;
  reg  [             CW-1:0] free_count_q;

  wire                       spare_open;
  wire                       fresh_left;
  wire                       from_fresh;
  wire                       from_queue;
  wire                       from_give;
  wire                       queue_push;
  wire                       queue_empty;
  wire [    SUR_TOKEN_W-1:0] queue_head;
  // the counter widened to a handle, upper bits always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUR_HANDLE_W+CW-1:0] fresh_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   SUR_HANDLE_W-1:0] fresh_handle;

  // queue level and room are implied by the free count
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       queue_full;
  wire [             CW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // refill order: counter, then queue, then a handle freed this cycle
  assign spare_open   = ~spare_valid_q | take;
  assign fresh_left   = (fresh_next != ORDERS_COUNT);
  assign from_fresh   = spare_open & fresh_left;
  assign from_queue   = spare_open & ~fresh_left & ~queue_empty;
  assign from_give    = spare_open & ~fresh_left & queue_empty & give;
  assign queue_push   = give & ~from_give;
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
      end else if (from_queue) begin
        spare_valid_q <= 1'b1;
        spare_token_q <= queue_head;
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
    end else if (give && !take) begin
      free_count_q <= free_count_q + COUNT_ONE;
    end else if (take && !give) begin
      free_count_q <= free_count_q - COUNT_ONE;
    end
  end

  sur_fifo #(
      .WIDTH(SUR_TOKEN_W),
      .DEPTH(ORDERS)
  ) u_recycle (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(give_token),
      .pop      (from_queue),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  assign spare_valid = spare_valid_q;
  assign spare_token = spare_token_q;
  assign free_count  = free_count_q;

endmodule
