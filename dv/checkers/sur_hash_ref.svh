// Reference of the table hashes and of the index sets that ingress sends

// Set bit j of sub-table sub is the parity of the key AND T[j+width-1:j].
function automatic int unsigned hash_ref(logic [127:0] key, int width, int w, int sub);
  logic [127:0] matrix = sub ? 128'hE6E39F2BDB83ADF7E93D5A68948140F7 : 128'h3D28F89EF16DFF20153E21E78FB03D4A;
  logic [127:0] mask = (width >= 128) ? '1 : (128'd1 << width) - 1;
  int unsigned  set = 0;
  for (int j = 0; j < w; j++)
    if (^(key & (matrix >> j) & mask))
      set |= 1 << j;
  return set;
endfunction

// both sets of the client key, then both of the original key, at full width
function automatic logic [SUR_SETS_W-1:0] order_sets_ref(logic [SUR_SESSION_W-1:0] session,
                                                         logic [SUR_CLORDID_W-1:0] client_id,
                                                         logic [SUR_CLORDID_W-1:0] orig_id);
  logic [SUR_SETS_W-1:0] sets;
  sets[SUR_SETS_CLIENT +: SUR_INDEX_SET_W] = SUR_INDEX_SET_W'(hash_ref({session, client_id}, SUR_SESSION_W + SUR_CLORDID_W, SUR_INDEX_SET_W, 0));
  sets[SUR_SETS_CLIENT + SUR_INDEX_SET_W +: SUR_INDEX_SET_W] =
      SUR_INDEX_SET_W'(hash_ref({session, client_id}, SUR_SESSION_W + SUR_CLORDID_W, SUR_INDEX_SET_W, 1));
  sets[SUR_SETS_ORIG +: SUR_INDEX_SET_W] = SUR_INDEX_SET_W'(hash_ref({session, orig_id}, SUR_SESSION_W + SUR_CLORDID_W, SUR_INDEX_SET_W, 0));
  sets[SUR_SETS_ORIG + SUR_INDEX_SET_W +: SUR_INDEX_SET_W] =
      SUR_INDEX_SET_W'(hash_ref({session, orig_id}, SUR_SESSION_W + SUR_CLORDID_W, SUR_INDEX_SET_W, 1));
  return sets;
endfunction

// the specification's example of the index, session 5 and ID 0x0123456789ABCDEF, at w bits
function automatic bit index_example_ok(int w);
  logic [SUR_SESSION_W+SUR_CLORDID_W-1:0] key = {4'd5, 64'h0123_4567_89AB_CDEF};
  int unsigned                            mask = (1 << w) - 1;
  return hash_ref(key, SUR_SESSION_W + SUR_CLORDID_W, w, 0) == (32'h19E8 & mask)
      && hash_ref(key, SUR_SESSION_W + SUR_CLORDID_W, w, 1) == (32'h0C92 & mask);
endfunction
