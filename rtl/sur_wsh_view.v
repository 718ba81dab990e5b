// Payload views of the wash matcher at P9, P10 and P11
//
// A stage's view is the payload word of the entry its operation works on. At
// P8 the read that left at P5 is replaced by the newest of the writes issued
// since (three in history and the one of this cycle) that hit the same place,
// and at P9 and P10 the registered view by the write of the cycle. Writes are
// whole words, so a hit also clears the error flags that decide. A stage with
// no entry sees an empty word. The views and their flags are registered into
// the next stage. The flags and the place of the read itself go down beside
// them to P10 and P11, also when a write overtook the word or the operation
// lost the place, because every read counts what it found.
module sur_wsh_view (
  clk,
  rst_n,
  read_valid,
  read_focus,
  read_word,
  read_single,
  read_double,
  bus_valid,
  bus_focus,
  bus_word,
  focus,
  fvalid,
  view9,
  view10,
  view11,
  view_dbe9,
  read_sbe10,
  read_dbe10,
  read_place10,
  read_sbe11,
  read_dbe11,
  view_dbe10
);

  parameter FOC_W = 16;
  parameter WORD_W = 3264;

  input clk;
  input rst_n;
  input read_valid;
  input [FOC_W-1:0] read_focus;
  input [WORD_W-1:0] read_word;
  input read_single;
  input read_double;
  input bus_valid;
  input [FOC_W-1:0] bus_focus;
  input [WORD_W-1:0] bus_word;
  input [3*FOC_W-1:0] focus;
  input [2:0] fvalid;
  output [WORD_W-1:0] view9;
  output [WORD_W-1:0] view10;
  output [WORD_W-1:0] view11;
  output view_dbe9;
  output read_sbe10;
  output read_dbe10;
  output [FOC_W-1:0] read_place10;
  output read_sbe11;
  output read_dbe11;
  // a double in the P10 view before the write of the cycle
  output view_dbe10;

  reg  [WORD_W-1:0] view9_q;
  reg  [WORD_W-1:0] view10_q;
  reg  [WORD_W-1:0] view11_q;
  reg  [       1:0] dbe_q;
  reg  [       2:0] read_sbe_q;
  reg  [       2:0] read_dbe_q;
  reg  [ FOC_W-1:0] read_place9;
  reg  [ FOC_W-1:0] read_place10_q;
  reg               hist0_valid;
  reg               hist1_valid;
  reg               hist2_valid;
  reg  [ FOC_W-1:0] hist0_focus;
  reg  [ FOC_W-1:0] hist1_focus;
  reg  [ FOC_W-1:0] hist2_focus;
  reg  [WORD_W-1:0] hist0_word;
  reg  [WORD_W-1:0] hist1_word;
  reg  [WORD_W-1:0] hist2_word;
  wire [WORD_W-1:0] word8;
  wire [WORD_W-1:0] word9;
  wire [WORD_W-1:0] word10;
  wire [       1:0] dbe;

  wire [ FOC_W-1:0] focus8 = focus[0+:FOC_W];
  wire [ FOC_W-1:0] focus9 = focus[FOC_W+:FOC_W];
  wire [ FOC_W-1:0] focus10 = focus[2*FOC_W+:FOC_W];

  // P8
  wire              use_read8 = read_valid & (read_focus == focus8);
  wire              hit2_8 = hist2_valid & (hist2_focus == focus8);
  wire              hit1_8 = hist1_valid & (hist1_focus == focus8);
  wire              hit0_8 = hist0_valid & (hist0_focus == focus8);
  wire              bus8 = bus_valid & (bus_focus == focus8);
  wire              any8 = bus8 | hit0_8 | hit1_8 | hit2_8;

  assign word8 = ~fvalid[0] ? {WORD_W{1'b0}}
               : bus8 ? bus_word
               : hit0_8 ? hist0_word
               : hit1_8 ? hist1_word
               : hit2_8 ? hist2_word
               : use_read8 ? read_word : {WORD_W{1'b0}};
  assign dbe[0] = fvalid[0] & ~any8 & use_read8 & read_double;

  // P9 and P10
  wire bus9 = bus_valid & (bus_focus == focus9);
  wire bus10 = bus_valid & (bus_focus == focus10);

  assign word9  = ~fvalid[1] ? {WORD_W{1'b0}} : bus9 ? bus_word : view9_q;
  assign dbe[1] = fvalid[1] & ~bus9 & dbe_q[0];

  assign word10 = ~fvalid[2] ? {WORD_W{1'b0}} : bus10 ? bus_word : view10_q;

  // views of the next stages and the three writes before the current one
  always @(posedge clk) begin
    view9_q        <= word8;
    view10_q       <= word9;
    view11_q       <= word10;
    hist0_word     <= bus_word;
    hist1_word     <= hist0_word;
    hist2_word     <= hist1_word;
    read_place9    <= read_focus;
    read_place10_q <= read_place9;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbe_q       <= 2'b00;
      read_sbe_q  <= 3'b000;
      read_dbe_q  <= 3'b000;
      hist0_valid <= 1'b0;
      hist1_valid <= 1'b0;
      hist2_valid <= 1'b0;
      hist0_focus <= {FOC_W{1'b0}};
      hist1_focus <= {FOC_W{1'b0}};
      hist2_focus <= {FOC_W{1'b0}};
    end else begin
      dbe_q       <= dbe[1:0];
      read_sbe_q  <= {read_sbe_q[1:0], read_valid & read_single};
      read_dbe_q  <= {read_dbe_q[1:0], read_valid & read_double};
      hist0_valid <= bus_valid;
      hist1_valid <= hist0_valid;
      hist2_valid <= hist1_valid;
      hist0_focus <= bus_focus;
      hist1_focus <= hist0_focus;
      hist2_focus <= hist1_focus;
    end
  end

  assign view9        = view9_q;
  assign view10       = view10_q;
  assign view11       = view11_q;
  assign view_dbe9    = dbe_q[0];
  assign view_dbe10   = dbe_q[1];
  assign read_sbe10   = read_sbe_q[1];
  assign read_dbe10   = read_dbe_q[1];
  assign read_place10 = read_place10_q;
  assign read_sbe11   = read_sbe_q[2];
  assign read_dbe11   = read_dbe_q[2];

endmodule
