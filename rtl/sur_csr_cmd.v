// Table commands of the register file
//
// A TBL_CMD write copies TBL_ADDR and TBL_DATA into the command and raises it
// to the arbiter in sur_evt, which takes it with evt_ctl_ack. Commands that
// name an unknown table, write a read-only table, read a write-only one or give
// an address beyond the full-size depth are refused here and never launch. The
// unit that owns the table answers with done, read data and status, and a read
// loads TBL_DATA. The copy stays put until the command is done, so the owners
// can take it at any stage while software writes the next address and record.
module sur_csr_cmd (
  clk,
  rst_n,
  cmd_start,
  cmd_word,
  addr_write,
  data_write,
  data_index,
  write_data,
  evt_ctl_ack,
  map_ctl_done,
  map_ctl_rdata,
  map_ctl_status,
  ari_ctl_done,
  ari_ctl_rdata,
  ari_ctl_status,
  wot_ctl_done,
  wot_ctl_rdata,
  wot_ctl_status,
  exp_ctl_done,
  exp_ctl_rdata,
  exp_ctl_status,
  wsh_ctl_done,
  wsh_ctl_rdata,
  wsh_ctl_status,
  thr_ctl_done,
  thr_ctl_status,
  busy,
  request,
  kind,
  table_id,
  write,
  address,
  data,
  register_addr,
  register_data,
  status_double,
  status_single,
  status_not_found,
  status_bad
);

  `include "sur_defs.vh"
  `include "sur_regs.vh"

  input clk;
  input rst_n;
  input cmd_start;
  input [31:0] cmd_word;
  input addr_write;
  input data_write;
  input [3:0] data_index;
  input [31:0] write_data;
  input evt_ctl_ack;
  input map_ctl_done;
  input [SUR_CTL_DATA_W-1:0] map_ctl_rdata;
  input [3:0] map_ctl_status;
  input ari_ctl_done;
  input [SUR_CTL_DATA_W-1:0] ari_ctl_rdata;
  input [3:0] ari_ctl_status;
  input wot_ctl_done;
  input [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  input [3:0] wot_ctl_status;
  input exp_ctl_done;
  input [SUR_CTL_DATA_W-1:0] exp_ctl_rdata;
  input [3:0] exp_ctl_status;
  input wsh_ctl_done;
  input [SUR_CTL_DATA_W-1:0] wsh_ctl_rdata;
  input [3:0] wsh_ctl_status;
  input thr_ctl_done;
  input [3:0] thr_ctl_status;
  output busy;
  output request;
  output [SUR_OP_W-1:0] kind;
  output [SUR_TID_W-1:0] table_id;
  output write;
  output [SUR_CTL_ADDR_W-1:0] address;
  output [SUR_CTL_DATA_W-1:0] data;
  output [15:0] register_addr;
  output [SUR_CTL_DATA_W-1:0] register_data;
  output status_double;
  output status_single;
  output status_not_found;
  output status_bad;

  // Address limits at full size
  localparam [16:0] ACCOUNT_DEPTH = SUR_ACCOUNTS;
  localparam [16:0] LIMIT_DEPTH = SUR_LIMITS;
  localparam [16:0] GROUP_DEPTH = SUR_GROUPS;
  localparam [16:0] SYMBOL_DEPTH = SUR_SYMBOLS;
  localparam [16:0] ORDER_DEPTH = SUR_ORDERS;
  localparam [16:0] EXECID_DEPTH = SUR_EXECID_SETS;

  // INDEX and WASH addresses: sub-table in bit 15, set below, nothing between
  localparam INDEX_SET_W = $clog2(SUR_INDEX_SETS);
  localparam INDEX_SPARE_W = 15 - INDEX_SET_W;
  localparam WASH_SPARE_W = 15 - SUR_WASH_SET_W;

  reg [SUR_TID_W-1:0] tbl_table;
  reg tbl_write;
  reg [15:0] tbl_addr;
  reg [SUR_CTL_DATA_W-1:0] tbl_data;
  reg [15:0] held_addr;
  reg [SUR_CTL_DATA_W-1:0] held_data;
  reg tbl_busy;
  reg tbl_req;
  reg [SUR_OP_W-1:0] tbl_kind;
  reg tbl_double;
  reg tbl_single;
  reg tbl_not_found;
  reg tbl_bad;

  // command decode
  wire [SUR_TID_W-1:0] cmd_table;
  wire cmd_write;
  wire [16:0] cmd_addr;
  reg cmd_bad;
  reg [SUR_OP_W-1:0] cmd_kind;

  assign cmd_table = cmd_word[SUR_TBL_CMD_TABLE+:SUR_TID_W];
  assign cmd_write = cmd_word[SUR_TBL_CMD_WRITE];
  assign cmd_addr  = {1'b0, tbl_addr};

  // The owning unit checks the depth of a reduced build and answers with its
  // bad-command bit.
  always @* begin
    cmd_kind = SUR_OP_NONE;
    cmd_bad  = 1'b0;
    case (cmd_table)
      SUR_TID_ACCOUNT: cmd_bad = (cmd_addr >= ACCOUNT_DEPTH);
      SUR_TID_LIMIT:   cmd_bad = (cmd_addr >= LIMIT_DEPTH);
      SUR_TID_GROUP:   cmd_bad = (cmd_addr >= GROUP_DEPTH);
      SUR_TID_SYMBOL:  cmd_bad = (cmd_addr >= SYMBOL_DEPTH);
      SUR_TID_LOCK: begin
        cmd_kind = cmd_write ? SUR_OP_CTL_LOCK_CLEAR : SUR_OP_CTL_LOCK_READ;
        cmd_bad  = (cmd_addr >= ACCOUNT_DEPTH);
      end
      SUR_TID_EXPOSURE: begin
        cmd_kind = cmd_write ? SUR_OP_CTL_EXP_WRITE : SUR_OP_CTL_EXP_READ;
        cmd_bad  = (cmd_addr >= ACCOUNT_DEPTH);
      end
      SUR_TID_POSITION: begin
        cmd_kind = cmd_write ? SUR_OP_CTL_POS_WRITE : SUR_OP_CTL_POS_READ;
        cmd_bad  = (cmd_addr >= ACCOUNT_DEPTH);
      end
      SUR_TID_ORDER: begin
        cmd_kind = cmd_write ? SUR_OP_CTL_ORDER_RETIRE : SUR_OP_CTL_ORDER_READ;
        cmd_bad  = (cmd_addr >= ORDER_DEPTH);
      end
      SUR_TID_INDEX: begin
        cmd_kind = SUR_OP_CTL_CLEAR;
        cmd_bad  = !cmd_write || (tbl_addr[INDEX_SET_W+:INDEX_SPARE_W] != {INDEX_SPARE_W{1'b0}});
      end
      SUR_TID_WASH: begin
        cmd_kind = cmd_write ? SUR_OP_CTL_CLEAR : SUR_OP_CTL_WASH_READ;
        cmd_bad  = (tbl_addr[SUR_WASH_SET_W+:WASH_SPARE_W] != {WASH_SPARE_W{1'b0}});
      end
      SUR_TID_BUCKET: begin
        cmd_kind = SUR_OP_CTL_CLEAR;
        cmd_bad  = !cmd_write || (cmd_addr >= ACCOUNT_DEPTH);
      end
      SUR_TID_EXECID: begin
        cmd_kind = SUR_OP_CTL_CLEAR;
        cmd_bad  = !cmd_write || (cmd_addr >= EXECID_DEPTH);
      end
      SUR_TID_LOCATE: begin
        cmd_kind = SUR_OP_CTL_LOCATE;
        cmd_bad  = !cmd_write || (cmd_addr >= ACCOUNT_DEPTH);
      end
      default:         cmd_bad = 1'b1;
    endcase
  end

  // completion from the owner of the table
  reg owner_done;
  reg [SUR_CTL_DATA_W-1:0] owner_rdata;
  reg [3:0] owner_status;

  always @* begin
    case (tbl_table)
      SUR_TID_SYMBOL: begin
        owner_done   = ari_ctl_done;
        owner_rdata  = ari_ctl_rdata;
        owner_status = ari_ctl_status;
      end
      SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_LOCATE: begin
        owner_done   = exp_ctl_done;
        owner_rdata  = exp_ctl_rdata;
        owner_status = exp_ctl_status;
      end
      SUR_TID_ORDER, SUR_TID_INDEX, SUR_TID_EXECID: begin
        owner_done   = wot_ctl_done;
        owner_rdata  = wot_ctl_rdata;
        owner_status = wot_ctl_status;
        // A retire also reads the handle's WASH_LOC and payload words, and
        // sur_wsh gives their findings at the same P11 as sur_wot's done.
        if (tbl_table == SUR_TID_ORDER && tbl_write) owner_status[1:0] = wot_ctl_status[1:0] | wsh_ctl_status[1:0];
      end
      SUR_TID_BUCKET: begin
        owner_done   = thr_ctl_done;
        owner_rdata  = {SUR_CTL_DATA_W{1'b0}};
        owner_status = thr_ctl_status;
      end
      SUR_TID_WASH: begin
        owner_done   = wsh_ctl_done;
        owner_rdata  = wsh_ctl_rdata;
        owner_status = wsh_ctl_status;
      end
      default: begin
        owner_done   = map_ctl_done;
        owner_rdata  = map_ctl_rdata;
        owner_status = map_ctl_status;
      end
    endcase
  end

  wire tbl_finish;

  assign tbl_finish = tbl_busy && !tbl_req && owner_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_table     <= {SUR_TID_W{1'b0}};
      tbl_write     <= 1'b0;
      tbl_addr      <= 16'd0;
      tbl_busy      <= 1'b0;
      tbl_req       <= 1'b0;
      tbl_kind      <= SUR_OP_NONE;
      tbl_double    <= 1'b0;
      tbl_single    <= 1'b0;
      tbl_not_found <= 1'b0;
      tbl_bad       <= 1'b0;
    end else begin
      if (cmd_start) begin
        tbl_table     <= cmd_table;
        tbl_write     <= cmd_write;
        tbl_kind      <= cmd_kind;
        tbl_busy      <= !cmd_bad;
        tbl_req       <= !cmd_bad;
        tbl_double    <= 1'b0;
        tbl_single    <= 1'b0;
        tbl_not_found <= 1'b0;
        tbl_bad       <= cmd_bad;
      end else begin
        if (tbl_req && evt_ctl_ack) tbl_req <= 1'b0;
        if (tbl_finish) begin
          tbl_busy      <= 1'b0;
          tbl_double    <= owner_status[0];
          tbl_single    <= owner_status[1];
          tbl_not_found <= owner_status[2];
          tbl_bad       <= owner_status[3];
        end
      end

      if (addr_write) tbl_addr <= write_data[15:0];
    end
  end

  // command copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_addr <= 16'd0;
      held_data <= {SUR_CTL_DATA_W{1'b0}};
    end else if (cmd_start) begin
      held_addr <= tbl_addr;
      held_data <= tbl_data;
    end
  end

  // TBL_DATA, with the result of a read
  integer word_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_data <= {SUR_CTL_DATA_W{1'b0}};
    end else if (tbl_finish && !tbl_write) begin
      tbl_data <= owner_rdata;
    end else if (data_write) begin
      for (word_index = 0; word_index < SUR_TBL_DATA_WORDS; word_index = word_index + 1)
      if (data_index == word_index[3:0]) tbl_data[32*word_index+:32] <= write_data;
    end
  end

  assign busy             = tbl_busy;
  assign request          = tbl_req;
  assign kind             = tbl_kind;
  assign table_id         = tbl_table;
  assign write            = tbl_write;
  assign address          = held_addr;
  assign data             = held_data;
  assign register_addr    = tbl_addr;
  assign register_data    = tbl_data;
  assign status_double    = tbl_double;
  assign status_single    = tbl_single;
  assign status_not_found = tbl_not_found;
  assign status_bad       = tbl_bad;

endmodule
