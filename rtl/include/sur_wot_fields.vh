// Working-order table: index word, pending word and the operation fields
// that ride the stages, included in the modules of sur_wot after INDEX_SETS

localparam SET_W = $clog2(INDEX_SETS);
localparam WAYS = SUR_INDEX_WAYS;
localparam KEY_W = SUR_SESSION_W + SUR_CLORDID_W;

// index word
localparam IDX_VALID = 0;
localparam IDX_KEY = 1;
localparam IDX_HANDLE = IDX_KEY + KEY_W;
localparam IDX_W = IDX_HANDLE + SUR_HANDLE_W;

// pending word: valid, replace, then the link handle
localparam PEND_W = 2 + SUR_HANDLE_W;

// operation fields carried unchanged down the pipeline
localparam OP_KEY_A = 0;
localparam OP_KEY_B = OP_KEY_A + KEY_W;
localparam OP_SET0 = OP_KEY_B + KEY_W;
localparam OP_SET1 = OP_SET0 + SET_W;
localparam OP_ACCOUNT = OP_SET1 + SET_W;
localparam OP_SYMBOL = OP_ACCOUNT + SUR_ACCT_FIELD_W;
localparam OP_SELL = OP_SYMBOL + SUR_SYM_FIELD_W;
localparam OP_SHORT = OP_SELL + 1;
localparam OP_MARKET = OP_SHORT + 1;
localparam OP_QTY = OP_MARKET + 1;
localparam OP_GEN = OP_QTY + SUR_QTY_W;
localparam OP_EV_SESSION = OP_GEN + SUR_GEN_W;
localparam OP_EV_WORD2 = OP_EV_SESSION + 8;
localparam OP_EV_LEAVES = OP_EV_WORD2 + 32;
localparam OP_EV_QTY = OP_EV_LEAVES + SUR_QTY_W;
localparam OP_EV_EXEC = OP_EV_QTY + SUR_QTY_W;
localparam OP_EV_GATE = OP_EV_EXEC + SUR_EXECID_W;
localparam OP_W = OP_EV_GATE + 1;

// Stages that carry table data follow from the table latency, so the
// record read lands on P4 with the three-cycle tables.
localparam ST_A_DATA = SUR_P_RD_INDEX_A + SUR_TBL_RD_LAT;
localparam ST_B_DATA = SUR_P_RD_INDEX_B + SUR_TBL_RD_LAT;
localparam ST_REC_READ = SUR_P_RD_RECORD;
localparam ST_REC_DATA = ST_REC_READ + SUR_TBL_RD_LAT;
localparam ST_EV_READ = SUR_P_RD_EV_RECORD;
localparam ST_EV_DATA = ST_EV_READ + SUR_TBL_RD_LAT;
localparam ST_EV_KEYS = SUR_P_EV_KEYS;
localparam ST_EV_PRICE = SUR_P_EV_PRICE;
localparam ST_CHECK = SUR_P_DECIDE - 1;
localparam ST_DECIDE = SUR_P_DECIDE;
localparam ST_LAST = SUR_P_COMMIT;
localparam STAGES = ST_LAST + 1;

// execution reports, and the second operation of a replace reject
function is_report;
  input [SUR_OP_W-1:0] kind;
  is_report = (kind >= SUR_OP_EV_ACK) && (kind <= SUR_OP_EV_UNSOL_CANCEL);
endfunction

function reads_record;
  input [SUR_OP_W-1:0] kind;
  reads_record = is_report(kind) || (kind == SUR_OP_EV_REPL_RESTORE);
endfunction
