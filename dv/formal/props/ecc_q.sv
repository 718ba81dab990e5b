// Every finding that sur_ecc_q takes leaves once, in arrival order, with its
// report, and every finding that finds no room raises lost
module ecc_q_proof #(
  parameter int SOURCES = 2,
  parameter int SCRUBS = 1,
  parameter int DEPTH = 4
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [SOURCES-1:0]          push,
  input logic [SOURCES*21-1:0]       push_data,
  input logic [SCRUBS-1:0]           scrub_push,
  input logic [SCRUBS*21-1:0]        scrub_data,
  input logic                        arm,
  input logic [$clog2(SOURCES+SCRUBS)-1:0] pick
);

  localparam int INPUTS = SOURCES + SCRUBS;
  localparam int ER_W = 21;

  logic          scrub_hold, out_valid, stall, lost;
  logic [ER_W-1:0] out_data;

  sur_ecc_q #(
    .SOURCES(SOURCES), .SCRUBS(SCRUBS), .DEPTH(DEPTH), .STALL_LEVEL(2), .SCRUB_LEVEL(1)
  ) dut (
    .clk(clk), .rst_n(rst_n), .push(push), .push_data(push_data), .scrub_push(scrub_push),
    .scrub_data(scrub_data), .scrub_hold(scrub_hold), .out_valid(out_valid), .out_data(out_data),
    .stall(stall), .lost(lost)
  );

  // reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // Reference queue
  // Findings take the free entries in source order. An entry leaves in every
  // cycle in which the queue holds one, so its place is free again at once.
  logic [INPUTS-1:0]      all_push;
  logic [INPUTS*ER_W-1:0] all_data;
  logic [INPUTS-1:0]      taken;
  int                     occupancy, free, rank;

  assign all_push = {scrub_push, push};
  assign all_data = {scrub_data, push_data};

  always_comb begin
    free = DEPTH - occupancy + (occupancy != 0);
    rank = 0;
    for (int i = 0; i < INPUTS; i++) begin
      taken[i] = all_push[i] && rank < free;
      rank += all_push[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) occupancy <= 0;
    else occupancy <= occupancy - (occupancy != 0) + $countones(taken);

  // One watched finding
  logic            watching, done;
  logic [ER_W-1:0] watched;
  int              ahead, below;

  always_comb begin
    below = 0;
    for (int i = 0; i < INPUTS; i++)
      if (i < pick) below += taken[i];
  end

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      watching <= 1'b0;
      done     <= 1'b0;
      ahead    <= 0;
      watched  <= '0;
    end else if (!watching && !done) begin
      if (arm && pick < INPUTS && taken[pick]) begin
        watching <= 1'b1;
        watched  <= all_data[pick*ER_W+:ER_W];
        ahead    <= occupancy - (occupancy != 0) + below;
      end
    end else if (watching && occupancy != 0) begin
      if (ahead == 0) begin
        watching <= 1'b0;
        done     <= 1'b1;
      end else begin
        ahead <= ahead - 1;
      end
    end

  logic left_now;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) left_now <= 1'b0;
    else left_now <= watching && occupancy != 0 && ahead == 0;

  logic refused, popped;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      refused <= 1'b0;
      popped  <= 1'b0;
    end else begin
      refused <= |(all_push & ~taken);
      popped  <= occupancy != 0;
    end

  always_comb
    if (started) begin
      assert (out_valid == popped);
      assert (!left_now || out_valid && out_data == watched);
      assert (lost == refused);
      assert (ahead >= 0 && ahead < DEPTH && occupancy <= DEPTH);
    end

endmodule
