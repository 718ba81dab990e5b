// Index set hashes of one key: fold for sub-table 0, rotated fold for sub-table 1
module sur_wot_hash (
  key,
  set0,
  set1
);

  parameter KEY_W = 68;
  parameter SET_W = 13;

  localparam CHUNKS = (KEY_W + SET_W - 1) / SET_W;
  localparam PAD_W = CHUNKS * SET_W;

  input [KEY_W-1:0] key;
  output [SET_W-1:0] set0;
  output [SET_W-1:0] set1;

  // XOR of the SET_W-bit chunks, the last one zero padded
  function [SET_W-1:0] fold;
    input [KEY_W-1:0] value;
    reg [PAD_W-1:0] padded;
    integer c;
    begin
      padded            = {PAD_W{1'b0}};
      padded[KEY_W-1:0] = value;
      fold              = {SET_W{1'b0}};
      for (c = 0; c < CHUNKS; c = c + 1) begin
        fold = fold ^ padded[c*SET_W+:SET_W];
      end
    end
  endfunction

  // chunk c is rotated left by c mod SET_W before the XOR
  function [SET_W-1:0] rotated_fold;
    input [KEY_W-1:0] value;
    reg [PAD_W-1:0] padded;
    integer c;
    integer b;
    begin
      padded            = {PAD_W{1'b0}};
      padded[KEY_W-1:0] = value;
      rotated_fold      = {SET_W{1'b0}};
      for (c = 0; c < CHUNKS; c = c + 1) begin
        for (b = 0; b < SET_W; b = b + 1) begin
          rotated_fold[(b+c)%SET_W] = rotated_fold[(b+c)%SET_W] ^ padded[c*SET_W+b];
        end
      end
    end
  endfunction

  assign set0 = fold(key);
  assign set1 = rotated_fold(key);

endmodule
