// Tables of the unit under test for error injection

  // one tag table per sub-table and way, addressed by set
  task automatic inject_tag(int sub, int set, int way, int bit_a, int bit_b);
    case (sub * WAYS + way)
      0:  dut.u_tags.gen_way[0].u_tbl.inject(set, bit_a, bit_b);
      1:  dut.u_tags.gen_way[1].u_tbl.inject(set, bit_a, bit_b);
      2:  dut.u_tags.gen_way[2].u_tbl.inject(set, bit_a, bit_b);
      3:  dut.u_tags.gen_way[3].u_tbl.inject(set, bit_a, bit_b);
      4:  dut.u_tags.gen_way[4].u_tbl.inject(set, bit_a, bit_b);
      5:  dut.u_tags.gen_way[5].u_tbl.inject(set, bit_a, bit_b);
      6:  dut.u_tags.gen_way[6].u_tbl.inject(set, bit_a, bit_b);
      7:  dut.u_tags.gen_way[7].u_tbl.inject(set, bit_a, bit_b);
      8:  dut.u_tags.gen_way[8].u_tbl.inject(set, bit_a, bit_b);
      9:  dut.u_tags.gen_way[9].u_tbl.inject(set, bit_a, bit_b);
      10: dut.u_tags.gen_way[10].u_tbl.inject(set, bit_a, bit_b);
      11: dut.u_tags.gen_way[11].u_tbl.inject(set, bit_a, bit_b);
      12: dut.u_tags.gen_way[12].u_tbl.inject(set, bit_a, bit_b);
      13: dut.u_tags.gen_way[13].u_tbl.inject(set, bit_a, bit_b);
      14: dut.u_tags.gen_way[14].u_tbl.inject(set, bit_a, bit_b);
      default: dut.u_tags.gen_way[15].u_tbl.inject(set, bit_a, bit_b);
    endcase
  endtask

  function automatic int tag_word_bits();
    return dut.u_tags.gen_way[0].u_tbl.WORD_W;
  endfunction

  function automatic int tag_data_bits();
    return dut.u_tags.gen_way[0].u_tbl.DATA_W;
  endfunction

  // slots in one table per sub-table and side, addressed by set and way
  task automatic inject_payload(int sub, int set, int way, int side, int bit_a, int bit_b);
    case (sub * 2 + side)
      0: dut.u_pay.gen_pay[0].u_tbl.inject(set * WAYS + way, bit_a, bit_b);
      1: dut.u_pay.gen_pay[1].u_tbl.inject(set * WAYS + way, bit_a, bit_b);
      2: dut.u_pay.gen_pay[2].u_tbl.inject(set * WAYS + way, bit_a, bit_b);
      default: dut.u_pay.gen_pay[3].u_tbl.inject(set * WAYS + way, bit_a, bit_b);
    endcase
  endtask

  function automatic int payload_word_bits();
    return dut.u_pay.gen_pay[0].u_tbl.WORD_W;
  endfunction

  function automatic int payload_data_bits();
    return dut.u_pay.gen_pay[0].u_tbl.DATA_W;
  endfunction

  // WASH_LOC words by handle
  task automatic inject_loc(int handle, int bit_a, int bit_b);
    dut.u_loc.u_tbl.inject(handle, bit_a, bit_b);
  endtask

  function automatic int loc_word_bits();
    return dut.u_loc.u_tbl.WORD_W;
  endfunction

  function automatic int loc_data_bits();
    return dut.u_loc.u_tbl.DATA_W;
  endfunction
