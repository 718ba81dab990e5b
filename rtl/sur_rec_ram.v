// One-port record table with SECDED, an init sweep and a scrub walk, read data two cycles after the request
//
// We split the table into banks on the low address bits only so that the
// init sweep, which writes every bank in parallel, fits the sweep budget of
// ROW_LIMIT cycles. The macro read and the bank mux take the first cycle and
// the Hsiao decode ends in the output register of the second. Every access
// before init_done is ignored. The scrub walk reads one word at a time in
// cycles without an access, decodes it in a decoder of its own, and writes a
// corrected word back in a later free cycle.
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
  scrub_join,
  scrub_ready,
  scrub_part_single,
  scrub_part_double,
  scrub_word_single,
  scrub_word_double,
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
  // A word stored in parts has one table per part, and their walks must read
  // in the same cycles to give one finding per word. scrub_ready says that the
  // walk has nothing in flight, and it comes from registers. The unit drives
  // scrub_join high when every other part is ready and sees no access in this
  // cycle. The parts show their decode flags on scrub_part_* in the decode
  // cycle, and the unit returns the flags of the whole word on scrub_word_*,
  // which decide the write-back. A table that holds whole words ties
  // scrub_join high and its part flags to its word flags.
  input scrub_join;
  output scrub_ready;
  output scrub_part_single;
  output scrub_part_double;
  input scrub_word_single;
  input scrub_word_double;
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

  // scrub walk
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [AW-1:0] LAST_ADDR = LAST_WORD[AW-1:0];

  reg [AW-1:0] scrub_addr;
  reg scrub_lap_q;
  reg scrub_read_q;
  reg [AW-1:0] scrub_read_addr;
  reg [BANKS-1:0] scrub_read_bank;
  reg scrub_decode_valid;
  reg scrub_decode_keep;
  reg [AW-1:0] scrub_decode_addr;
  reg [WORD_W-1:0] scrub_decode_word;
  reg finding_valid;
  reg finding_double;
  reg [AW-1:0] finding_addr;
  reg writeback_pending;
  reg [DATA_W-1:0] writeback_data;
  reg scrub_err_valid_q;
  reg [AW-1:0] scrub_err_addr_q;
  reg scrub_err_double_q;

  wire idle;
  wire scrub_busy;
  wire scrub_read;
  wire writeback;
  wire side_access;
  wire [AW-1:0] side_addr;
  wire [ROW_W-1:0] side_row;
  wire [BANKS-1:0] side_hit;
  wire port_select;
  wire [ROW_W-1:0] other_row;
  wire [WORD_W-1:0] other_word;
  wire [CHECK_W-1:0] writeback_check;
  wire [WORD_W-1:0] writeback_word;
  wire [DATA_W-1:0] scrub_fixed;
  wire [CHECK_W-1:0] unused_scrub_syndrome;
  wire [2*LANES-1:0] unused_scrub_lanes;
  wire scrub_single;
  wire scrub_double;
  wire part_correct;
  wire read_overwritten;
  wire decode_overwritten;
  wire finding_overwritten;
  wire report_grant;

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

  // Scrub reads and write-backs use the cycles without an access. Their row
  // and word come from registers and share one mux input with the sweep, so
  // the port address and data still pass a single 2:1 mux.
  assign idle        = init_done_q & ~en;
  assign scrub_busy  = scrub_read_q | scrub_decode_valid | finding_valid | writeback_pending;
  assign scrub_ready = ~scrub_busy;
  assign scrub_read  = idle & scrub_ready & scrub_join & scrub_en & ~scrub_hold;
  assign writeback   = idle & writeback_pending;
  assign side_access = scrub_read | writeback;
  assign side_addr   = writeback_pending ? finding_addr : scrub_addr;
  assign port_select = init_done_q & en;

  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_writeback_enc (
      .data (writeback_data),
      .check(writeback_check)
  );

  assign writeback_word = {writeback_check, writeback_data};
  assign other_word     = init_done_q ? writeback_word : {WORD_W{1'b0}};
  assign other_row      = init_done_q ? side_row : init_row;
  assign word           = port_select ? {wcheck, wdata} : other_word;

  genvar bank;

  generate
    if (BANK_W == 0) begin : one_bank
      assign row      = port_select ? addr[ROW_W-1:0] : other_row;
      assign side_row = side_addr[ROW_W-1:0];
      assign bank_hit = 1'b1;
      assign side_hit = 1'b1;
    end else begin : split
      assign row      = port_select ? addr[AW-1:BANK_W] : other_row;
      assign side_row = side_addr[AW-1:BANK_W];
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : select
        assign bank_hit[bank] = (addr[BANK_W-1:0] == bank);
        assign side_hit[bank] = (side_addr[BANK_W-1:0] == bank);
      end
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
      sur_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) ram (
          .clk  (clk),
          .en   (~init_done_q | (access & bank_hit[bank]) | (side_access & side_hit[bank])),
          .we   (~init_done_q | (access & we) | writeback),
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

  // Read-back for testbenches: the corrected data at a logical address, with
  // the flags its check bits give, as a read would see it with no operation
  // in flight. Call it on a quiet table.
  integer peek_bank;
  integer peek_row;
  reg [WORD_W-1:0] peek_word;
  reg peek_pending;
  event peek_now;
  wire [DATA_W-1:0] peek_fixed;
  wire [CHECK_W-1:0] unused_peek_syndrome;
  wire [2*LANES-1:0] unused_peek_lanes;
  wire peek_single;
  wire peek_double;

  initial peek_pending = 1'b0;

  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_peek_dec (
      .data       (peek_word[DATA_W-1:0]),
      .check      (peek_word[WORD_W-1:DATA_W]),
      .data_fixed (peek_fixed),
      .syndrome   (unused_peek_syndrome),
      .lane_single(unused_peek_lanes[0+:LANES]),
      .lane_double(unused_peek_lanes[LANES+:LANES]),
      .single     (peek_single),
      .double     (peek_double)
  );

  task peek;
    input integer address;
    output [DATA_W-1:0] data;
    output single_error;
    output double_error;
    begin
      peek_bank    = address & (BANKS - 1);
      peek_row     = address >> BANK_W;
      peek_pending = 1'b1;
      ->peek_now;
      wait (!peek_pending);
      #0;
      data         = peek_fixed;
      single_error = peek_single;
      double_error = peek_double;
    end
  endtask

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_peek
      always @(peek_now) begin
        if (peek_bank == bank) begin
          gen_bank[bank].ram.peek(peek_row, peek_word);
          peek_pending = 1'b0;
        end
      end
    end
  endgenerate

  task peek_data;
    input integer address;
    output [DATA_W-1:0] data;
    reg unused_single;
    reg unused_double;
    begin
      peek(address, data, unused_single, unused_double);
    end
  endtask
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

  // walk address and lap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_addr  <= {AW{1'b0}};
      scrub_lap_q <= 1'b0;
    end else begin
      scrub_lap_q <= scrub_read & (scrub_addr == LAST_ADDR);
      if (scrub_read) scrub_addr <= (scrub_addr == LAST_ADDR) ? {AW{1'b0}} : scrub_addr + 1'b1;
    end
  end

  // A write to the scrubbed address from the cycle after the scrub read on
  // takes the write-back away. The read cycle itself has no access.
  assign read_overwritten    = access & we & (addr == scrub_read_addr);
  assign decode_overwritten  = access & we & (addr == scrub_decode_addr);
  assign finding_overwritten = access & we & (addr == finding_addr);

  // Scrub read data is taken from the macros in a register of its own, so the
  // operation read path only sees one more flop load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q       <= 1'b0;
      scrub_read_addr    <= {AW{1'b0}};
      scrub_read_bank    <= {BANKS{1'b0}};
      scrub_decode_valid <= 1'b0;
      scrub_decode_keep  <= 1'b0;
      scrub_decode_addr  <= {AW{1'b0}};
    end else begin
      scrub_read_q       <= scrub_read;
      scrub_decode_valid <= scrub_read_q;
      scrub_decode_keep  <= ~read_overwritten;
      if (scrub_read) begin
        scrub_read_addr <= scrub_addr;
        scrub_read_bank <= side_hit;
      end
      if (scrub_read_q) scrub_decode_addr <= scrub_read_addr;
    end
  end

  always @(posedge clk) begin
    if (scrub_read_q) scrub_decode_word <= bank_mux(bank_rdata, scrub_read_bank);
  end

  // scrub decode
  sur_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_scrub_dec (
      .data       (scrub_decode_word[DATA_W-1:0]),
      .check      (scrub_decode_word[WORD_W-1:DATA_W]),
      .data_fixed (scrub_fixed),
      .syndrome   (unused_scrub_syndrome),
      .lane_single(unused_scrub_lanes[0+:LANES]),
      .lane_double(unused_scrub_lanes[LANES+:LANES]),
      .single     (scrub_single),
      .double     (scrub_double)
  );

  // A part is written back only when it is single itself and no part of its
  // word is double.
  assign scrub_part_single = scrub_decode_valid & scrub_single & ~scrub_double;
  assign scrub_part_double = scrub_decode_valid & scrub_double;
  assign part_correct      = scrub_part_single & scrub_word_single & ~scrub_word_double;

  // One finding is held until its report has left and its write-back is done
  // or dropped. The walk waits for both.
  assign report_grant      = finding_valid & ~scrub_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finding_valid     <= 1'b0;
      finding_double    <= 1'b0;
      finding_addr      <= {AW{1'b0}};
      writeback_pending <= 1'b0;
    end else begin
      if (scrub_decode_valid) begin
        finding_valid     <= scrub_single | scrub_double;
        finding_double    <= scrub_double;
        finding_addr      <= scrub_decode_addr;
        writeback_pending <= part_correct & scrub_decode_keep & ~decode_overwritten;
      end else begin
        if (report_grant) finding_valid <= 1'b0;
        if (writeback | finding_overwritten) writeback_pending <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (scrub_decode_valid) writeback_data <= scrub_fixed;
  end

  // scrub report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_err_valid_q  <= 1'b0;
      scrub_err_addr_q   <= {AW{1'b0}};
      scrub_err_double_q <= 1'b0;
    end else begin
      scrub_err_valid_q  <= report_grant;
      scrub_err_double_q <= report_grant & finding_double;
      scrub_err_addr_q   <= finding_addr;
    end
  end

  assign scrub_lap        = scrub_lap_q;
  assign scrub_err_valid  = scrub_err_valid_q;
  assign scrub_err_addr   = scrub_err_addr_q;
  assign scrub_err_double = scrub_err_double_q;

endmodule
