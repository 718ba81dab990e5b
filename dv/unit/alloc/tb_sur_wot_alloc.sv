// Handle allocator and free list unit test against a queue model of the free handles

`ifndef ALLOC_ORDERS
`define ALLOC_ORDERS 64
`endif

module tb_sur_wot_alloc;

`include "sur_defs.vh"

  localparam int ORDERS     = `ALLOC_ORDERS;
  localparam int CW         = $clog2(ORDERS + 1);
  localparam int WORD_W     = SUR_TOKEN_W + 8;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int MAX_ERRORS = 20;

  // Tokens freed into an empty list go to the spare and the two read-ahead
  // registers first, and only the ones after them are stored, from row 0 after
  // a reset.
  localparam int HELD_AHEAD = 3;

  // cycles after a drop in which the free count may show fewer handles
  localparam int DROP_SETTLE = 8;

  logic                   clk;
  logic                   rst_n;
  logic                   take;
  logic                   give;
  logic [SUR_TOKEN_W-1:0] give_token;
  logic                   spare_valid;
  logic [SUR_TOKEN_W-1:0] spare_token;
  logic [CW-1:0]          free_count;
  logic                   scrub_en;
  logic                   scrub_hold;
  logic                   scrub_lap;
  logic                   err_valid;
  logic                   err_double;
  logic [15:0]            err_addr;
  logic                   err_scrub;

  sur_wot_alloc #(
    .ORDERS (ORDERS)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .give        (give),
    .give_token  (give_token),
    .spare_valid (spare_valid),
    .spare_token (spare_token),
    .free_count  (free_count),
    .scrub_en    (scrub_en),
    .scrub_hold  (scrub_hold),
    .scrub_lap   (scrub_lap),
    .err_valid   (err_valid),
    .err_double  (err_double),
    .err_addr    (err_addr),
    .err_scrub   (err_scrub)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int progress;

  mem_watchdog #(
    .STALL_CYCLES (50000),
    .MAX_CYCLES   (MAX_CYCLES)
  ) u_watchdog (
    .clk      (clk),
    .progress (progress)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef struct {
    int          row;
    logic [31:0] token;
    bit          double;
    bit          live;
    int          retired_at;
    int          hold_at_retire;
    int          op_seen;
    int          scrub_seen;
  } flip_t;

  // free tokens in allocation order, the spare's first
  logic [31:0] pool [$];
  bit          in_use [ORDERS];
  flip_t       flips [$];

  int errors;
  int cycle;
  int takes;
  int gives;
  int drops;
  int op_singles;
  int scrub_singles;
  int scrub_doubles;
  int laps;
  int last_drop;
  int overwritten_fixes;
  int round_takes;
  int hold_cycles;

  // stimulus state
  bit want_take;
  bit want_give;
  bit spaced;
  bit promise_q [2];
  bit take_q;
  bit en_q;
  bit hold_q;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS)
      $fatal(1, "too many errors");
  endfunction

  function automatic void model_reset();
    pool.delete();
    flips.delete();
    for (int h = 0; h < ORDERS; h++) begin
      pool.push_back({17'd0, 15'(h)});
      in_use[h] = 1'b0;
    end
    last_drop = -DROP_SETTLE;
  endfunction

  function automatic int flip_at(int row);
    foreach (flips[i])
      if (flips[i].live && flips[i].row == row)
        return i;
    return -1;
  endfunction

  // A walk finding can wait behind scrub_hold after the read-ahead has taken
  // its word, so it may name a flip that has just left.
  function automatic int late_flip_at(int row);
    foreach (flips[i])
      if (!flips[i].live && flips[i].row == row
          && (cycle - flips[i].retired_at) - (hold_cycles - flips[i].hold_at_retire) <= 4)
        return i;
    return -1;
  endfunction

  function automatic void retire(int i);
    flips[i].live = 1'b0;
    flips[i].retired_at = cycle;
    flips[i].hold_at_retire = hold_cycles;
  endfunction

  function automatic int flip_of(logic [31:0] token);
    foreach (flips[i])
      if (flips[i].live && flips[i].token == token)
        return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle at the falling edge: reports, checks, then the inputs
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    int i;
    int found;

    if (err_valid === 1'b1) begin
      i = flip_at(int'(err_addr));
      if (i < 0 && err_scrub === 1'b1)
        i = late_flip_at(int'(err_addr));
      if (i < 0) begin
        fail($sformatf("report of row %0d (double %b, scrub %b) without a flip there", err_addr, err_double,
                       err_scrub));
      end else if (err_double !== flips[i].double) begin
        fail($sformatf("row %0d reported double %b, injected double %b", err_addr, err_double, flips[i].double));
      end else if (err_scrub) begin
        if (hold_q)
          fail("scrub report while scrub_hold was high");
        flips[i].scrub_seen++;
        if (flips[i].double)
          scrub_doubles++;
        else
          scrub_singles++;
        if (!flips[i].double && flips[i].scrub_seen > 1)
          fail($sformatf("single in row %0d reported by the walk %0d times", err_addr, flips[i].scrub_seen));
      end else begin
        flips[i].op_seen++;
        if (flips[i].op_seen > 1)
          fail($sformatf("row %0d read ahead %0d times", err_addr, flips[i].op_seen));
        if (flips[i].double) begin
          // the token leaves the free handles for good
          found = -1;
          foreach (pool[k])
            if (pool[k] == flips[i].token)
              found = k;
          if (found < 0)
            fail($sformatf("dropped token %08h is not free", flips[i].token));
          else
            pool.delete(found);
          if (spare_valid === 1'b1 && spare_token === flips[i].token)
            fail($sformatf("dropped token %08h is in the spare", flips[i].token));
          retire(i);
          drops++;
          last_drop = cycle;
        end else begin
          op_singles++;
        end
      end
    end else if (err_valid !== 1'b0) begin
      fail("err_valid unknown");
    end

    if (scrub_lap === 1'b1) begin
      laps++;
      if (!(en_q && !hold_q))
        fail("scrub_lap without a walk cycle");
    end

    if (cycle - last_drop > DROP_SETTLE) begin
      if (free_count !== CW'(pool.size()))
        fail($sformatf("free_count %0d, expected %0d", free_count, pool.size()));
      if (spare_valid !== (pool.size() > 0))
        fail($sformatf("spare_valid %b with %0d free handles", spare_valid, pool.size()));
    end else if (free_count > pool.size()) begin
      fail($sformatf("free_count %0d above the %0d free handles", free_count, pool.size()));
    end
  endtask

  task automatic drive();
    logic [31:0] token;
    int h;
    int i;
    bit promise;
    bit to_front;

    take = 1'b0;
    give = 1'b0;
    give_token = '0;

    // After a drop the spare can be empty while tokens are stored, and a freed
    // handle then goes straight into the spare. Only this order of the model
    // reads the design, because it hangs on when the read-ahead refills.
    to_front = (spare_valid !== 1'b1 || (want_take && promise_q[1] && !(spaced && take_q)))
               && dut.fresh_left === 1'b0 && dut.list_head_valid === 1'b0;

    // An order takes only what it was promised at P9, two cycles earlier, as
    // the unit's commit stage does.
    if (want_take && promise_q[1] && !(spaced && take_q)) begin
      take = 1'b1;
      takes++;
      round_takes++;
      if (spare_valid !== 1'b1) begin
        fail("take without a spare");
      end else if (pool.size() == 0) begin
        fail("take with no free handle in the model");
      end else if (spare_token !== pool[0]) begin
        fail($sformatf("allocated %08h, expected %08h", spare_token, pool[0]));
      end
      if (pool.size() > 0) begin
        token = pool.pop_front();
        in_use[token[14:0]] = 1'b1;
        i = flip_of(token);
        if (i >= 0) begin
          if (flips[i].double)
            fail($sformatf("token %08h with a double-bit error was allocated", token));
          else if (flips[i].op_seen + flips[i].scrub_seen == 0)
            fail($sformatf("single in row %0d was never reported", flips[i].row));
          retire(i);
        end
      end
    end

    if (want_give) begin
      h = $urandom_range(0, ORDERS - 1);
      for (int n = 0; n < ORDERS && !in_use[h]; n++)
        h = (h + 1) % ORDERS;
      if (in_use[h] && !(take && token[14:0] == 15'(h))) begin
        give = 1'b1;
        give_token = {17'($urandom()), 15'(h)};
        in_use[h] = 1'b0;
        if (to_front)
          pool.push_front(give_token);
        else
          pool.push_back(give_token);
        gives++;
      end
    end

    promise = give || free_count > 1 || (free_count == 1 && !take);
    promise_q[1] = promise_q[0];
    promise_q[0] = promise;
    take_q = take;
  endtask

  always @(posedge clk) begin
    en_q   <= scrub_en;
    hold_q <= scrub_hold;
    if (scrub_hold)
      hold_cycles <= hold_cycles + 1;
    if (rst_n && dut.u_free.fix_valid && dut.u_free.fix_overwritten)
      overwritten_fixes++;
  end

  task automatic step();
    cycle++;
    check_outputs();
    drive();
    progress = cycle;
  endtask

  task automatic cycles(int count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  task automatic idle_inputs();
    want_take = 1'b0;
    want_give = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    take = 1'b0;
    give = 1'b0;
    idle_inputs();
    promise_q[0] = 1'b0;
    promise_q[1] = 1'b0;
    take_q = 1'b0;
    model_reset();
    repeat (2)
      @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // random takes and gives, the walk on and off
  task automatic run_order(int count, bit walk);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      want_take = $urandom_range(0, 2) != 0;
      want_give = $urandom_range(0, 2) == 0;
      if (n % 1000 < 300)
        want_give = $urandom_range(0, 5) == 0;
      if (walk) begin
        if (n % 97 == 0)
          scrub_en = $urandom_range(0, 3) != 0;
        scrub_hold = $urandom_range(0, 7) == 0;
      end
      step();
    end
  endtask

  // every fresh handle taken, then freed ones stored from row 0
  task automatic fill_list(int freed);
    apply_reset();
    want_take = 1'b1;
    while (pool.size() > 0) begin
      @(negedge clk);
      step();
    end
    idle_inputs();
    cycles(4);
    for (int n = 0; n < freed; n++) begin
      @(negedge clk);
      want_give = 1'b1;
      step();
    end
    idle_inputs();
    cycles(4);
  endtask

  // Flips in distinct stored rows, a third of them double, or with run set
  // doubles in consecutive rows, which leave the read-ahead short of tokens.
  task automatic inject_rows(int freed, int count, bit doubles, bit run = 1'b0);
    int rows [$];
    int row;
    int bit_a;
    int bit_b;
    int first;
    flip_t flip;
    if (run) begin
      first = $urandom_range(0, freed - HELD_AHEAD - count);
      for (int r = first; r < first + count; r++)
        rows.push_back(r);
    end else begin
      for (int r = 0; r < freed - HELD_AHEAD; r++)
        rows.push_back(r);
      rows.shuffle();
    end
    for (int n = 0; n < count && n < rows.size(); n++) begin
      row = rows[n];
      bit_a = $urandom_range(0, WORD_W - 1);
      flip.double = run || (doubles && $urandom_range(0, 2) == 0);
      if (flip.double) begin
        do
          bit_b = $urandom_range(0, WORD_W - 1);
        while (bit_b == bit_a);
      end else begin
        bit_b = -1;
      end
      flip.row = row;
      flip.token = pool[HELD_AHEAD + row];
      flip.live = 1'b1;
      flip.op_seen = 0;
      flip.scrub_seen = 0;
      flips.push_back(flip);
      dut.u_free.inject(row, bit_a, bit_b);
    end
  endtask

  // take every free handle, with a few gives mixed in early on
  task automatic empty_list(int give_cycles);
    int start;
    int expected;
    expected = pool.size();
    round_takes = 0;
    start = cycle;
    want_take = 1'b1;
    while (pool.size() > 0 || free_count != 0 || cycle - start < give_cycles + 20) begin
      @(negedge clk);
      want_give = (cycle - start < give_cycles) && $urandom_range(0, 3) == 0;
      step();
      if (cycle - start > 20 * ORDERS) begin
        fail("list never emptied");
        break;
      end
    end
    idle_inputs();
    cycles(DROP_SETTLE + 2);
    if (pool.size() != 0)
      fail($sformatf("%0d free handles left in the model", pool.size()));
    if (free_count !== 0 || spare_valid !== 1'b0)
      fail($sformatf("free_count %0d, spare_valid %b after the last take", free_count, spare_valid));
    foreach (flips[i]) begin
      if (flips[i].live)
        fail($sformatf("flip in row %0d never read ahead", flips[i].row));
      if (flips[i].double && flips[i].op_seen != 1)
        fail($sformatf("double in row %0d read ahead %0d times", flips[i].row, flips[i].op_seen));
    end
  endtask

  // singles corrected and doubles dropped on the read-ahead, no walk
  task automatic run_ecc(int rounds);
    int freed;
    int doubles;
    for (int r = 0; r < rounds; r++) begin
      freed = $urandom_range(HELD_AHEAD + 8, ORDERS - 4);
      fill_list(freed);
      if (r % 4 == 3)
        inject_rows(freed, $urandom_range(2, 5), 1'b1, 1'b1);
      else
        inject_rows(freed, $urandom_range(1, 6), 1'b1);
      doubles = 0;
      foreach (flips[i])
        doubles += flips[i].double;
      empty_list(r % 2 == 0 ? 0 : 40);
      foreach (flips[i])
        if (flips[i].scrub_seen != 0 || (!flips[i].double && flips[i].op_seen != 1))
          fail($sformatf("row %0d: %0d read-ahead and %0d walk reports", flips[i].row, flips[i].op_seen,
                         flips[i].scrub_seen));
      // ORDERS_FULL one handle earlier for each double
      if (r % 2 == 0 && round_takes != freed - doubles)
        fail($sformatf("%0d allocations from %0d freed tokens with %0d doubles", round_takes, freed, doubles));
    end
  endtask

  // The walk finds every flip while the list rests: a single is written back,
  // so the read-ahead later finds it clean, and a double stays.
  task automatic run_walk(int rounds);
    int freed;
    int lap_start;
    for (int r = 0; r < rounds; r++) begin
      freed = $urandom_range(HELD_AHEAD + 8, ORDERS - 4);
      fill_list(freed);
      inject_rows(freed, $urandom_range(1, 6), 1'b1);
      lap_start = laps;
      scrub_en = 1'b1;
      for (int n = 0; n < 40 * ORDERS; n++) begin
        @(negedge clk);
        scrub_hold = (n / 50) % 3 == 1;
        step();
      end
      scrub_hold = 1'b0;
      cycles(20);
      if (laps - lap_start < 4)
        fail($sformatf("only %0d laps while the list rested", laps - lap_start));
      foreach (flips[i])
        if (flips[i].scrub_seen == 0)
          fail($sformatf("walk missed row %0d", flips[i].row));
      scrub_en = $urandom_range(0, 1);
      empty_list(0);
      foreach (flips[i])
        if (!flips[i].double && flips[i].op_seen != 0)
          fail($sformatf("single in row %0d was not written back", flips[i].row));
      // an empty list laps in every cycle of the walk
      scrub_en = 1'b0;
      cycles(2);
      scrub_en = 1'b1;
      lap_start = laps;
      for (int n = 0; n < 40; n++) begin
        @(negedge clk);
        scrub_hold = n % 5 == 0;
        step();
      end
      scrub_en = 1'b0;
      scrub_hold = 1'b0;
      cycles(2);
      if (laps - lap_start != 32)
        fail($sformatf("%0d laps in 32 walk cycles of an empty list", laps - lap_start));
    end
  endtask

  // A single read by the walk whose row is freed and written again before the
  // write-back finds an idle cycle: the new token must survive.
  task automatic run_rewrite(int rounds);
    int freed;
    int row;
    int fixes;
    for (int r = 0; r < rounds; r++) begin
      freed = ORDERS - 8;
      fill_list(freed);
      inject_rows(freed, 1, 1'b0);
      row = flips[0].row;
      fixes = overwritten_fixes;
      scrub_en = 1'b1;
      // Only the stimulus waits on the walk, so that the traffic starts in the
      // cycle in which the scrub read is decoded and leaves no idle cycle.
      forever begin
        @(negedge clk);
        if (dut.u_free.walk_pending === 1'b1 && int'(dut.u_free.walk_read_row) == row) break;
        step();
        if (flips[0].scrub_seen > 0 || cycle > MAX_CYCLES / 2) begin
          fail("the walk passed the row before the traffic started");
          break;
        end
      end
      scrub_en = 1'b0;
      spaced = 1'b0;
      want_take = 1'b1;
      want_give = 1'b1;
      step();
      cycles(3 * ORDERS);
      spaced = 1'b1;
      idle_inputs();
      cycles(10);
      if (overwritten_fixes == fixes)
        fail("no write-back was dropped for a rewritten row");
      empty_list(0);
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition)
      fail($sformatf("scenario did not reach: %s", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string scenario;
    int count;

    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "order";
    if (!$value$plusargs("count=%d", count))
      count = 1000;
    take = 1'b0;
    give = 1'b0;
    give_token = '0;
    scrub_en = 1'b0;
    scrub_hold = 1'b0;
    spaced = 1'b1;
    idle_inputs();
    model_reset();
    rst_n = 1'b0;
    repeat (3)
      @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "order": run_order(count, 1'b0);
      "order_walk": run_order(count, 1'b1);
      "ecc": run_ecc(count);
      "walk": run_walk(count);
      "rewrite": run_rewrite(count);
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    idle_inputs();
    scrub_en = 1'b0;
    cycles(DROP_SETTLE + 4);

    require(takes > 0 && gives > 0, "takes and gives");
    case (scenario)
      "order", "order_walk": require(takes > ORDERS && gives > ORDERS, "recycled handles");
      "ecc": require(drops > 0 && op_singles > 0, "dropped doubles and corrected singles");
      "walk": require(scrub_singles > 0 && scrub_doubles > 0 && laps > 0, "walk findings and laps");
      "rewrite": require(scrub_singles > 0, "walk findings");
      default: ;
    endcase

    $display("scenario %s: %0d takes, %0d gives, %0d drops, %0d read-ahead singles, walk %0d singles %0d doubles, %0d laps, %0d write-backs dropped",
             scenario, takes, gives, drops, op_singles, scrub_singles, scrub_doubles, laps, overwritten_fixes);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
