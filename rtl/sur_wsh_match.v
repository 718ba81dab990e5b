// Price and market compare of the opposing slots of one wash entry with an order
module sur_wsh_match (
  word,
  sell,
  market,
  price,
  crossing
);

  `include "sur_defs.vh"

  localparam SIDE_SLOTS = SUR_WASH_SLOTS;
  localparam SLOTS = 2 * SIDE_SLOTS;

  input [SLOTS*SUR_WS_W-1:0] word;
  input sell;
  input market;
  input [SUR_WS_PRICE_W-1:0] price;
  output [SIDE_SLOTS-1:0] crossing;

  wire [SLOTS-1:0] slot_market;
  wire [SLOTS-1:0] price_ok;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      // only the price and the market flag take part in the compare
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUR_WS_W-1:0] slot = word[g*SUR_WS_W+:SUR_WS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SUR_WS_PRICE_W-1:0] slot_price = slot[SUR_WS_PRICE+:SUR_WS_PRICE_W];
      assign slot_market[g] = slot[SUR_WS_MARKET];
      // a resting buy crosses at or above the price, a resting sell at or below
      if (g < SIDE_SLOTS) begin : gen_buy
        assign price_ok[g] = (slot_price >= price);
      end else begin : gen_sell
        assign price_ok[g] = (slot_price <= price);
      end
    end
  endgenerate

  assign crossing = ({SIDE_SLOTS{market}}
                            | (sell ? slot_market[SIDE_SLOTS-1:0] : slot_market[SLOTS-1:SIDE_SLOTS])
                            | (sell ? price_ok[SIDE_SLOTS-1:0] : price_ok[SLOTS-1:SIDE_SLOTS]));

endmodule
