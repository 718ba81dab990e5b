// Two flips in one 64-bit lane make a double error; flips in two lanes are two
// corrected singles, because the check bits cover each lane on its own.
task automatic pick_bits(int data_w, output int bit_a, output int bit_b);
  int lane;
  int lane_w;
  lane = $urandom_range(0, (data_w + 63) / 64 - 1);
  lane_w = (lane * 64 + 64 <= data_w) ? 64 : data_w - lane * 64;
  bit_a = lane * 64 + $urandom_range(0, lane_w - 1);
  do
    bit_b = lane * 64 + $urandom_range(0, lane_w - 1);
  while (bit_b == bit_a);
endtask
