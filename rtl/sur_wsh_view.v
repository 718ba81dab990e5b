// Payload views of the wash matcher at P8, P9 and P10
//
// A stage's view is the payload word of the entry its operation works on. At
// P8 the read that left at P5 is replaced by the newest of the writes issued
// since (three in history and the one of this cycle) that hit the same place,
// and at P9 and P10 the registered view by the write of the cycle. Writes are
// whole words, so a hit also clears the error flags. A stage with no entry
// sees an empty word.
module sur_wsh_view (
  read_valid,
  read_focus,
  read_word,
  read_single,
  read_double,
  hist0_valid,
  hist0_focus,
  hist0_word,
  hist1_valid,
  hist1_focus,
  hist1_word,
  hist2_valid,
  hist2_focus,
  hist2_word,
  bus_valid,
  bus_focus,
  bus_word,
  view9_word,
  view10_word,
  view_sbe,
  view_dbe,
  focus,
  fvalid,
  out_word8,
  out_word9,
  out_word10,
  out_sbe,
  out_dbe
);

  parameter FOC_W = 16;
  parameter WORD_W = 3264;

  input read_valid;
  input [FOC_W-1:0] read_focus;
  input [WORD_W-1:0] read_word;
  input read_single;
  input read_double;
  input hist0_valid;
  input [FOC_W-1:0] hist0_focus;
  input [WORD_W-1:0] hist0_word;
  input hist1_valid;
  input [FOC_W-1:0] hist1_focus;
  input [WORD_W-1:0] hist1_word;
  input hist2_valid;
  input [FOC_W-1:0] hist2_focus;
  input [WORD_W-1:0] hist2_word;
  input bus_valid;
  input [FOC_W-1:0] bus_focus;
  input [WORD_W-1:0] bus_word;
  input [WORD_W-1:0] view9_word;
  input [WORD_W-1:0] view10_word;
  input [1:0] view_sbe;
  input [1:0] view_dbe;
  input [3*FOC_W-1:0] focus;
  input [2:0] fvalid;
  output [WORD_W-1:0] out_word8;
  output [WORD_W-1:0] out_word9;
  output [WORD_W-1:0] out_word10;
  output [2:0] out_sbe;
  output [2:0] out_dbe;

  wire [FOC_W-1:0] focus8 = focus[0+:FOC_W];
  wire [FOC_W-1:0] focus9 = focus[FOC_W+:FOC_W];
  wire [FOC_W-1:0] focus10 = focus[2*FOC_W+:FOC_W];

  // P8
  wire use_read8 = read_valid & (read_focus == focus8);
  wire hit2_8 = hist2_valid & (hist2_focus == focus8);
  wire hit1_8 = hist1_valid & (hist1_focus == focus8);
  wire hit0_8 = hist0_valid & (hist0_focus == focus8);
  wire bus8 = bus_valid & (bus_focus == focus8);
  wire any8 = bus8 | hit0_8 | hit1_8 | hit2_8;

  assign out_word8 = ~fvalid[0] ? {WORD_W{1'b0}}
                   : bus8 ? bus_word
                   : hit0_8 ? hist0_word
                   : hit1_8 ? hist1_word
                   : hit2_8 ? hist2_word
                   : use_read8 ? read_word : {WORD_W{1'b0}};
  assign out_sbe[0] = fvalid[0] & ~any8 & use_read8 & read_single;
  assign out_dbe[0] = fvalid[0] & ~any8 & use_read8 & read_double;

  // P9 and P10
  wire bus9 = bus_valid & (bus_focus == focus9);
  wire bus10 = bus_valid & (bus_focus == focus10);

  assign out_word9  = ~fvalid[1] ? {WORD_W{1'b0}} : bus9 ? bus_word : view9_word;
  assign out_sbe[1] = fvalid[1] & ~bus9 & view_sbe[0];
  assign out_dbe[1] = fvalid[1] & ~bus9 & view_dbe[0];

  assign out_word10 = ~fvalid[2] ? {WORD_W{1'b0}} : bus10 ? bus_word : view10_word;
  assign out_sbe[2] = fvalid[2] & ~bus10 & view_sbe[1];
  assign out_dbe[2] = fvalid[2] & ~bus10 & view_dbe[1];

endmodule
