// Checks bound into every sur_ecc_q
module sur_ecc_q_chk #(
  parameter int SOURCES = 4,
  parameter int SCRUBS = 1,
  parameter int DEPTH = 32,
  parameter int ER_W = 21
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic [SOURCES-1:0]       push,
  input logic [SOURCES*ER_W-1:0]  push_data,
  input logic [SCRUBS-1:0]        scrub_push,
  input logic [SCRUBS*ER_W-1:0]   scrub_data,
  input logic                     out_valid,
  input logic [ER_W-1:0]          out_data,
  input logic                     lost
);

  localparam int INPUTS = SOURCES + SCRUBS;

  // The testbench may run clocks before its first reset.
  bit reset_seen;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) reset_seen <= 1'b1;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || !reset_seen);

  // reference queue: findings take the free entries in source order, and one
  // leaves in every cycle that finds the queue holding one
  logic [ER_W-1:0]        expected[$];
  logic [ER_W-1:0]        head;
  logic [INPUTS-1:0]      all_push;
  logic [INPUTS*ER_W-1:0] all_data;
  logic                   refused;
  logic                   popped;

  assign all_push = {scrub_push, push};
  assign all_data = {scrub_data, push_data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      refused <= 1'b0;
      popped  <= 1'b0;
      head    <= '0;
    end else begin
      int free;
      logic any_refused;
      popped <= expected.size() != 0;
      if (expected.size() != 0) head <= expected.pop_front();
      free = DEPTH - expected.size();
      any_refused = 1'b0;
      for (int i = 0; i < INPUTS; i++)
        if (all_push[i]) begin
          if (free > 0) begin
            expected.push_back(all_data[i*ER_W+:ER_W]);
            free--;
          end else begin
            any_refused = 1'b1;
          end
        end
      refused <= any_refused;
    end
  end

  a_report_order: assert property (out_valid == popped && (!out_valid || out_data == head));
  a_lost_refused: assert property (lost == refused);

endmodule

bind sur_ecc_q sur_ecc_q_chk #(
  .SOURCES(SOURCES),
  .SCRUBS(SCRUBS),
  .DEPTH(DEPTH),
  .ER_W(SUR_ER_W)
) u_sur_ecc_q_chk (
  .clk(clk),
  .rst_n(rst_n),
  .push(push),
  .push_data(push_data),
  .scrub_push(scrub_push),
  .scrub_data(scrub_data),
  .out_valid(out_valid),
  .out_data(out_data),
  .lost(lost)
);
