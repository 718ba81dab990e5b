// RAM instances of each table for error injection
//
// Each table T has `SUR_MEM_INJECT_T(address, bit_a, bit_b), which flips stored
// bits of the word at the address that ECC reports name, and `SUR_MEM_BITS_T,
// the stored width of that word (data from bit 0, check bits above). The index
// and positions take the sub-table from address bit 15; an index error is
// injected into way 0 of the set, and so is a wash error, in the key of that way. A free-list
// address is the place of the entry in the list.

`define SUR_MEM_INJECT_ACCOUNT(a, x, y) tb_top.u_dut.u_map.u_account.inject(a, x, y)
`define SUR_MEM_BITS_ACCOUNT            tb_top.u_dut.u_map.u_account.WORD_W
`define SUR_MEM_INJECT_LIMIT(a, x, y)   tb_top.u_dut.u_map.u_limit.inject(a, x, y)
`define SUR_MEM_BITS_LIMIT              tb_top.u_dut.u_map.u_limit.WORD_W
`define SUR_MEM_INJECT_GROUP(a, x, y)   tb_top.u_dut.u_map.u_group.inject(a, x, y)
`define SUR_MEM_BITS_GROUP              tb_top.u_dut.u_map.u_group.WORD_W
`define SUR_MEM_INJECT_SYMBOL(a, x, y)  tb_top.u_dut.u_arith.u_symbol.inject(a, x, y)
`define SUR_MEM_BITS_SYMBOL             tb_top.u_dut.u_arith.u_symbol.WORD_W
// The reference fields of a SYMBOL word are a RAM of their own, with the same address
`define SUR_MEM_INJECT_REFERENCE(a, x, y) tb_top.u_dut.u_arith.u_reference.inject(a, x, y)
`define SUR_MEM_BITS_REFERENCE          tb_top.u_dut.u_arith.u_reference.WORD_W
`define SUR_MEM_INJECT_LOCK(a, x, y)    tb_top.u_dut.u_map.u_lock.inject(a, x, y)
`define SUR_MEM_BITS_LOCK               tb_top.u_dut.u_map.u_lock.WORD_W
`define SUR_MEM_INJECT_EXPOSURE(a, x, y) tb_top.u_dut.u_exp.u_acc.u_table.inject(a, x, y)
`define SUR_MEM_BITS_EXPOSURE           tb_top.u_dut.u_exp.u_acc.u_table.WORD_W
`define SUR_MEM_INJECT_POSITION(a, x, y) \
  if ((a) & 16'h8000) tb_top.u_dut.u_exp.u_pos.gen_sub[1].u_table.inject((a) & 16'h7FFF, x, y); \
  else tb_top.u_dut.u_exp.u_pos.gen_sub[0].u_table.inject((a) & 16'h7FFF, x, y)
`define SUR_MEM_BITS_POSITION           tb_top.u_dut.u_exp.u_pos.gen_sub[0].u_table.WORD_W
`define SUR_MEM_INJECT_ORDER(a, x, y)   tb_top.u_dut.u_wot.u_store.u_rec.inject(a, x, y)
`define SUR_MEM_BITS_ORDER              tb_top.u_dut.u_wot.u_store.u_rec.WORD_W
`define SUR_MEM_INJECT_INDEX(a, x, y) \
  if ((a) & 16'h8000) tb_top.u_dut.u_wot.u_index.gen_way[4].u_tbl.inject((a) & 16'h7FFF, x, y); \
  else tb_top.u_dut.u_wot.u_index.gen_way[0].u_tbl.inject((a) & 16'h7FFF, x, y)
`define SUR_MEM_BITS_INDEX              tb_top.u_dut.u_wot.u_index.gen_way[0].u_tbl.WORD_W
`define SUR_MEM_INJECT_WASH(a, x, y) \
  if ((a) & 16'h8000) tb_top.u_dut.u_wsh.u_tags.gen_way[8].u_tbl.inject((a) & 16'h7FFF, x, y); \
  else tb_top.u_dut.u_wsh.u_tags.gen_way[0].u_tbl.inject((a) & 16'h7FFF, x, y)
`define SUR_MEM_BITS_WASH               tb_top.u_dut.u_wsh.u_tags.gen_way[0].u_tbl.WORD_W
// The wash store by way: tag table 8 x sub-table + way, addressed by set, and payload table
// 2 x sub-table + side, addressed by set x ways + way.
`define SUR_MEM_WASH_TAG(i)             tb_top.u_dut.u_wsh.u_tags.gen_way[i].u_tbl
`define SUR_MEM_WASH_PAYLOAD(i)         tb_top.u_dut.u_wsh.u_pay.gen_pay[i].u_tbl
`define SUR_MEM_INJECT_WASH_LOC(a, x, y) tb_top.u_dut.u_wsh.u_loc.u_tbl.inject(a, x, y)
`define SUR_MEM_BITS_WASH_LOC           tb_top.u_dut.u_wsh.u_loc.u_tbl.WORD_W
`define SUR_MEM_INJECT_BUCKET(a, x, y)  tb_top.u_dut.u_thr.u_table.inject(a, x, y)
`define SUR_MEM_BITS_BUCKET             tb_top.u_dut.u_thr.u_table.WORD_W
`define SUR_MEM_INJECT_EXECID(a, x, y)  tb_top.u_dut.u_wot.u_xid.u_table.inject(a, x, y)
`define SUR_MEM_BITS_EXECID             tb_top.u_dut.u_wot.u_xid.u_table.WORD_W
`define SUR_MEM_INJECT_FREE(a, x, y)    tb_top.u_dut.u_wot.u_alloc.u_free.inject(a, x, y)
`define SUR_MEM_BITS_FREE               tb_top.u_dut.u_wot.u_alloc.u_free.WORD_W

// Read-back of the tables the control port reads, on a quiet table. Each
// SUR_MEM_PEEK_T(address, data) gives the corrected record of a table command
// READ of that table and address (a write-buffer entry ahead of its bank), and
// SUR_MEM_PEEK_FLAGS_T adds the single- and double-bit flags of its check
// bits. Positions are read a way at a time: sub-table, set, way, then the
// entry's valid flag, account, symbol and record. A FREE order record gives
// its whole stored word, not only the state and generation.
`define SUR_MEM_PEEK_ACCOUNT(a, d)      tb_top.u_dut.u_map.u_account.peek_data(a, d)
`define SUR_MEM_PEEK_LIMIT(a, d)        tb_top.u_dut.u_map.u_limit.peek_data(a, d)
`define SUR_MEM_PEEK_GROUP(a, d)        tb_top.u_dut.u_map.u_group.peek_data(a, d)
`define SUR_MEM_PEEK_SYMBOL(a, d)       tb_top.u_dut.u_arith.peek_symbol(a, d)
`define SUR_MEM_PEEK_LOCK(a, d)         tb_top.u_dut.u_map.peek_lock(a, d)
`define SUR_MEM_PEEK_EXPOSURE(a, d)     tb_top.u_dut.u_exp.u_acc.u_table.peek_data(a, d)
`define SUR_MEM_PEEK_ORDER(a, d)        tb_top.u_dut.u_wot.u_store.u_rec.peek_data(a, d)
`define SUR_MEM_PEEK_FLAGS_ACCOUNT(a, d, s, x)  tb_top.u_dut.u_map.u_account.peek(a, d, s, x)
`define SUR_MEM_PEEK_FLAGS_EXPOSURE(a, d, s, x) tb_top.u_dut.u_exp.u_acc.u_table.peek(a, d, s, x)
`define SUR_MEM_PEEK_FLAGS_ORDER(a, d, s, x)    tb_top.u_dut.u_wot.u_store.u_rec.peek(a, d, s, x)
`define SUR_MEM_PEEK_POSITION_WAY(sub, set, way, v, acct, sym, d) \
  tb_top.u_dut.u_exp.u_pos.peek_way(sub, set, way, v, acct, sym, d)
`define SUR_MEM_POSITION_WAYS           tb_top.u_dut.u_exp.u_pos.WAYS

// The refill counter R of the token buckets, which a test may read or deposit, and the
// assertion that R moves by one at most
`define SUR_THR_REFILLS                 tb_top.u_dut.u_thr.count_q
`define SUR_THR_REFILL_STEP             tb_top.u_dut.u_thr.u_thr_chk.a_refill_step

// The stall request of single tables, at the mark of their write buffers
`define SUR_TBL_STALL_EXPOSURE  tb_top.u_dut.u_exp.u_acc.u_table.stall_req
`define SUR_TBL_STALL_POSITION  (tb_top.u_dut.u_exp.u_pos.gen_sub[0].u_table.stall_req || \
                                 tb_top.u_dut.u_exp.u_pos.gen_sub[1].u_table.stall_req)
`define SUR_TBL_STALL_INDEX     (tb_top.u_dut.u_wot.u_index.gen_way[0].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[1].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[2].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[3].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[4].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[5].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[6].u_tbl.stall_req || \
                                 tb_top.u_dut.u_wot.u_index.gen_way[7].u_tbl.stall_req)
`define SUR_TBL_STALL_ORDER     tb_top.u_dut.u_wot.u_store.u_rec.stall_req
`define SUR_TBL_STALL_PENDING   tb_top.u_dut.u_wot.u_store.u_pend.stall_req
`define SUR_TBL_STALL_EXECID    tb_top.u_dut.u_wot.u_xid.u_table.stall_req
`define SUR_TBL_STALL_WASH_LOC  tb_top.u_dut.u_wsh.u_loc.u_tbl.stall_req
`define SUR_TBL_STALL_BUCKET    tb_top.u_dut.u_thr.u_table.stall_req
