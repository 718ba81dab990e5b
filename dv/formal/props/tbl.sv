// A read of sur_tbl returns the last write to its address issued in an earlier
// cycle, through the banks and the write buffer
module tbl_proof #(
  parameter int DEPTH = 8,
  parameter int DATA_W = 1,
  parameter int BUF_DEPTH = 4,
  parameter int LATE_WRITES = 1
) (
  input logic                     clk,
  input logic [$clog2(DEPTH)-1:0] pick_watched,
  input logic                     rst_n,
  input logic                     rd_en,
  input logic [$clog2(DEPTH)-1:0] rd_addr,
  input logic                     wr_en,
  input logic [$clog2(DEPTH)-1:0] wr_addr,
  input logic [DATA_W-1:0]        wr_data,
  input logic                     scrub_en,
  input logic                     scrub_hold
);

  localparam int AW = $clog2(DEPTH);
  localparam int LATENCY = 3;

  logic              rd_valid, rd_single, rd_double, scrub_lap, scrub_valid, scrub_single, scrub_double;
  logic              err_valid, err_double, err_scrub, stall_req, init_done;
  logic [DATA_W-1:0] rd_data;
  logic [AW-1:0]     scrub_result_addr, err_addr;
  logic [7:0]        scrub_syndrome, err_syndrome;
  logic              scrub_ready, scrub_part_single, scrub_part_double;
  logic [DATA_W-1:0] walk_data;

  sur_tbl #(
    .DEPTH(DEPTH), .DATA_W(DATA_W), .BUF_DEPTH(BUF_DEPTH), .LATE_WRITES(LATE_WRITES)
  ) dut (
    .clk(clk), .rst_n(rst_n), .rd_en(rd_en), .rd_addr(rd_addr), .rd_valid(rd_valid), .rd_data(rd_data),
    .rd_single(rd_single), .rd_double(rd_double), .wr_en(wr_en), .wr_addr(wr_addr), .wr_data(wr_data),
    .scrub_en(scrub_en), .scrub_hold(scrub_hold), .scrub_lap(scrub_lap), .scrub_ready(scrub_ready),
    .scrub_join(1'b1), .scrub_part_single(scrub_part_single), .scrub_part_double(scrub_part_double),
    .scrub_word_single(scrub_part_single), .scrub_word_double(scrub_part_double), .scrub_valid(scrub_valid),
    .scrub_result_addr(scrub_result_addr), .scrub_single(scrub_single), .scrub_double(scrub_double),
    .scrub_syndrome(scrub_syndrome), .walk_en(1'b0), .walk_data(walk_data), .rewrite(1'b0),
    .rewrite_data({DATA_W{1'b0}}), .err_valid(err_valid), .err_addr(err_addr), .err_double(err_double),
    .err_syndrome(err_syndrome), .err_scrub(err_scrub), .stall_req(stall_req), .init_done(init_done)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // Callers
  // Nothing reads or writes before the init sweep ends, and once the stall
  // request shows at most LATE_WRITES more writes arrive until it drops.
  int late;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) late <= 0;
    else if (!stall_req) late <= 0;
    else late <= late + wr_en;

  // The scrub walk stays off. It writes back only corrected words, and with
  // the RAM models no word is ever in error.
  always_comb begin
    assume (!scrub_en);
    assume (init_done || !rd_en && !wr_en);
    assume (!(stall_req && wr_en && late >= LATE_WRITES));
  end

  // The address we watch, its last write, and its reads in flight
  logic [AW-1:0] watched;
  always_ff @(posedge clk)
    if (!started) watched <= pick_watched;
  logic [DATA_W-1:0] last;
  logic [LATENCY:1]  reading;
  logic [LATENCY:1]  watching;
  logic [DATA_W-1:0] expected [LATENCY+1];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      last     <= '0;
      reading  <= '0;
      watching <= '0;
    end else begin
      if (wr_en && wr_addr == watched) last <= wr_data;
      reading  <= {reading[LATENCY-1:1], rd_en};
      watching <= {watching[LATENCY-1:1], rd_en && rd_addr == watched};
    end

  always_ff @(posedge clk) begin
    expected[1] <= last;
    for (int i = 2; i <= LATENCY; i++) expected[i] <= expected[i-1];
  end

  always_comb
    if (started) begin
      assert (rd_valid == reading[LATENCY]);
      assert (!watching[LATENCY] || rd_data == expected[LATENCY] && !rd_single && !rd_double);
      assert (!err_valid);
    end

endmodule
