// One-port record table with SECDED and an init sweep, read data two cycles after the request
//
// We split the table into banks on the low address bits only so that the
// init sweep, which writes every bank in parallel, fits the sweep budget of
// ROW_LIMIT cycles. The macro read and the bank mux take the first cycle and
// the Hsiao decode ends in the output register of the second. Every access
// before init_done is ignored.
module sur_rec_ram (
  clk,
  rst_n,
  en,
  we,
  addr,
  wdata,
  rd_data,
  rd_single,
  rd_double,
  scrub_en,
  scrub_hold,
  scrub_lap,
  scrub_err_valid,
  scrub_err_addr,
  scrub_err_double,
  init_done
);

  parameter DEPTH = 1024;
  parameter DATA_W = 32;
  parameter ROW_LIMIT = 8192;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LANES = (DATA_W + 63) / 64;
  localparam CHECK_W = 8 * LANES;
  localparam WORD_W = DATA_W + CHECK_W;
  localparam BANK_W = (DEPTH > 2 * ROW_LIMIT) ? 2 : (DEPTH > ROW_LIMIT) ? 1 : 0;
  localparam BANKS = 1 << BANK_W;
  localparam BANK_DEPTH = (DEPTH + BANKS - 1) >> BANK_W;
  localparam ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam LAST = BANK_DEPTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST[ROW_W-1:0];

  input clk;
  input rst_n;
  input en;
  input we;
  input [AW-1:0] addr;
  input [DATA_W-1:0] wdata;
  output [DATA_W-1:0] rd_data;
  output rd_single;
  output rd_double;
  // scrub walk through the cycles without an access: scrub_hold keeps scrub
  // reports and new scrub reads back, scrub_lap pulses when the walk has taken
  // its last address, and each scrub finding shows for one cycle
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output scrub_err_valid;
  output [AW-1:0] scrub_err_addr;
  output scrub_err_double;
  output init_done;

  reg [ROW_W-1:0] init_row;
  reg init_done_q;

  wire access;
  wire [ROW_W-1:0] row;
  wire [BANKS-1:0] bank_hit;
  wire [CHECK_W-1:0] wcheck;
  wire [WORD_W-1:0] word;
  wire [BANKS*WORD_W-1:0] bank_rdata;
  wire [WORD_W-1:0] read_word;
  wire [DATA_W-1:0] fixed;
  wire [CHECK_W-1:0] unused_syndrome;
  wire [2*LANES-1:0] unused_lanes;
  wire single;
  wire double;

  reg read_q;
  reg [BANKS-1:0] read_bank_q;
  reg [DATA_W-1:0] rd_data_q;
  reg rd_single_q;
  reg rd_double_q;

  // init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row    <= {ROW_W{1'b0}};
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      if (init_row == LAST_ROW) init_done_q <= 1'b1;
      else init_row <= init_row + 1'b1;
    end
  end

  assign access = en & init_done_q;

  // Zero data has zero check bits, so the sweep writes plain zeros.
  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (wdata),
      .check(wcheck)
  );

  assign word = init_done_q ? {wcheck, wdata} : {WORD_W{1'b0}};

  genvar bank;

  generate
    if (BANK_W == 0) begin : one_bank
      assign row      = init_done_q ? addr[ROW_W-1:0] : init_row;
      assign bank_hit = 1'b1;
    end else begin : split
      assign row = init_done_q ? addr[AW-1:BANK_W] : init_row;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : select
        assign bank_hit[bank] = (addr[BANK_W-1:0] == bank);
      end
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      sur_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) ram (
          .clk  (clk),
          .en   (~init_done_q | (access & bank_hit[bank])),
          .we   (~init_done_q | we),
          .addr (row),
          .wdata(word),
          .rdata(bank_rdata[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

`ifndef SYNTHESIS
  // Error injection for the testbench: flips stored bits of the word at a
  // logical address in whichever bank holds it. The task returns once the bank
  // has queued the flip, so calls may follow one another in one time step.
  integer inject_bank;
  integer inject_row;
  integer inject_bit_a;
  integer inject_bit_b;
  event   inject_now;
  reg     inject_pending;

  initial inject_pending = 1'b0;

  task inject;
    input integer address;
    input integer bit_a;
    input integer bit_b;
    begin
      inject_bank    = address & (BANKS - 1);
      inject_row     = address >> BANK_W;
      inject_bit_a   = bit_a;
      inject_bit_b   = bit_b;
      inject_pending = 1'b1;
      ->inject_now;
      wait (!inject_pending);
    end
  endtask

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_inject
      always @(inject_now) begin
        if (inject_bank == bank) begin
          gen_bank[bank].ram.inject(inject_row, inject_bit_a, inject_bit_b);
          inject_pending = 1'b0;
        end
      end
    end
  endgenerate
`endif

  // read select
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      read_bank_q <= {BANKS{1'b0}};
    end else begin
      read_q      <= access & ~we;
      read_bank_q <= bank_hit;
    end
  end

  function [WORD_W-1:0] bank_mux;
    input [BANKS*WORD_W-1:0] words;
    input [BANKS-1:0] hit;
    integer index;
    begin
      bank_mux = {WORD_W{1'b0}};
      for (index = 0; index < BANKS; index = index + 1)
      bank_mux = bank_mux | (words[index*WORD_W+:WORD_W] & {WORD_W{hit[index]}});
    end
  endfunction

  assign read_word = bank_mux(bank_rdata, read_bank_q);

  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data       (read_word[DATA_W-1:0]),
      .check      (read_word[WORD_W-1:DATA_W]),
      .data_fixed (fixed),
      .syndrome   (unused_syndrome),
      .lane_single(unused_lanes[0+:LANES]),
      .lane_double(unused_lanes[LANES+:LANES]),
      .single     (single),
      .double     (double)
  );

  // decoded output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_single_q <= 1'b0;
      rd_double_q <= 1'b0;
    end else begin
      rd_single_q <= read_q & single;
      rd_double_q <= read_q & double;
    end
  end

  always @(posedge clk) begin
    rd_data_q <= fixed & {DATA_W{read_q}};
  end

  assign rd_data   = rd_data_q;
  assign rd_single = rd_single_q;
  assign rd_double = rd_double_q;
  assign init_done = init_done_q;

  // The scrub walk is not built yet.
  wire unused_scrub = scrub_en | scrub_hold;
  assign scrub_lap        = 1'b0;
  assign scrub_err_valid  = 1'b0;
  assign scrub_err_addr   = {AW{1'b0}};
  assign scrub_err_double = 1'b0;

endmodule
