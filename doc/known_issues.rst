Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

None at present.

Features not built
------------------

None of the specification at present. The reference model does not model the scrub rate that the specification
gives (section Scrub). It treats ``SCRUB_PASSES`` as unknown and waits for the passes it needs, and no test measures
that rate.

Targets measured in part
------------------------

- Events in every other slot with spread keys. ``top_long_hot`` carries an event operation in every free slot of a
  100,000-order run on one account and symbol, with no stall. ``top_long_events`` runs the same pacing over the
  spread, corrupted and noisy flow of ``top_long``, but only for 20,000 packets in ``make test``, because its run
  time did not fit CI. Its 100,000-packet run has not been made. The 20,000-packet run passed with no stall in 40,239
  cycles with a beat offered, an event operation in all 19,998 free slots (110 more kept for record reads), every
  verdict at c24 with 7,094 of 20,130 packets accepted, 1,835 alarms and notices and 868 gate cancels as the model's,
  and the exposure of 16 accounts and 872 positions read back exact.
- The scrub under traffic. ``top_long_scrub`` runs 2,000 orders in ``make test`` and its 100,000-order run has not
  been made. The 2,000-order run passed with no stall, an event operation in all 1,999 free slots, every verdict at
  c24, and all 17 planted single-bit errors (ORDER, WASH_LOC and the free list at the start with the gate quiet, the
  other 14 under traffic) found once, written back and counted as the model's. No scrub pass ended during its 4,033
  cycles of traffic, against about 60,000 cycles for two passes at rest at its sizes, so the errors planted under
  traffic were found after it, and the scrub rate with every slot taken is not measured. ``top_scrub_traffic`` runs
  800 back-to-back orders with the scrub on and no stall in 1,600 offered cycles.
- The no-stall figures with an event in every free slot hold while no table command needs a slot of its own. Under
  the specification's launch rule such a command (an EXPOSURE, POSITION or ORDER read, for example) waits behind the
  events, and after ``SUR_CTL_STARVE`` cycles it takes a packet's slot, which holds order ingress for that cycle. The
  long runs send no table command while the orders flow.
- Wall time of the long runs. ``top_long_hot`` took 9 minutes of processor time, against the aim of 8 minutes for a
  run of 100,000 orders.

Timing
------

With the throttle checks registered over P8 and P9 (design, section Throttles), the full-size run of synthesis
(``make synth-one RUN=full:sur_top``) meets the 3,125 ps clock at the slow corner on the synthesis estimate of the
layout with +118 ps, at 3,703,995 cells, 702,322 registers and 14.21 mm2. That run was made on the throttle change
alone, at commit 96f2a28, before the report FIFOs of ``sur_wot``, the command copy and counters of ``sur_csr`` and
the write-buffer change joined it, and it has not been repeated on the merged RTL. Its four latest paths end in the
position unit of ``sur_exp`` at P10: from ``u_vdt.commit_p11`` into ``u_exp.u_pos.chain_record10_q`` (+118 ps and
+140 ps), from ``u_exp.u_acc.rec_q[9]`` (+125 ps) and from the handle allocator of ``sur_wot`` (+150 ps). The run
was ended by the out-of-memory killer at 10.2 GB while it wrote its endpoint reports, after the result line, so it
has no unrepaired figures, no macro-pin figures and no netlist. Before the change, the full-size run at commit
7b7505c missed by 97 ps, into the session bucket of ``sur_thr`` at P9.

Not every unit run and not the reduced-size run (``syn/layout_params.f``) has a figure at one commit, and the area
table per unit from the full-size run has not been written. The unit runs that were made, each on its own branch of
the work, are these. A unit run times the unit's inputs and outputs against a budget of 30% of the period unless
its own SDC in ``syn/`` gives the budget of the register that drives the input in the chip.

==========  ====================================  =============  ======================================================
Unit        Make target                           Estimate (ps)  Note
==========  ====================================  =============  ======================================================
sur_thr     ``make synth-one RUN=sur_thr:sur_thr  +18            93,449 cells, 20,904 flops. The previous RTL gave
            SYNTH_SDC=syn/sur_thr.sdc``                          +96 ps under the same target. Unrepaired, the throttle
                                                                 checks went from -110 ps to at least +91 ps, and the
                                                                 refill counter (``next_q``, -637 ps) is now the worst.
sur_map     ``make synth SYNTH_RUNS=sur_map``     +140           Unrepaired from -205 ps to +165 ps, with the lock
                                                                 write enable from registers and the write buffer's
                                                                 drain taken straight from its entry.
sur_wsh     ``make synth SYNTH_RUNS=sur_wsh``     +34            With ``syn/sur_wsh.sdc`` (``vdt_commit_p11`` at 15%,
                                                                 ``wot_token_p11`` at 20%). Unrepaired -444 ps, from
                                                                 the inputs at P0 and P2 into write buffers.
sur_exp     ``make synth SYNTH_RUNS=sur_exp``     +101           After the write-buffer change (-59 ps before).
sur_wot     ``make synth SYNTH_RUNS=sur_wot``     -146           Misses on paths from input ports timed against the
                                                                 30% budget (``ctl_data_p0`` into the event checks).
                                                                 The output ``wot_ev_close_p9`` misses by 99 ps on
                                                                 the same budgets. No unit SDC yet.
sur_csr     ``make synth SYNTH_RUNS=sur_csr``     +215           With the reason counters in flops.
sur_tbl     ``make synth SYNTH_RUNS=sur_tbl``     +1             Unrepaired -157 ps from ``rd_en``, an input with a
                                                                 30% budget that the units drive from registers.
==========  ====================================  =============  ======================================================

The report queue of ``sur_wot`` was replaced by one FIFO per report source (design, section ECC reports). Its unit
run gave the figures below, before at 895842a and after at f84cd3a.

===============================================  =============  =============
Figure, ``sur_wot`` unit run                     Before         After
===============================================  =============  =============
Cells                                            538,363        475,770
Registers                                        96,331         92,985
Area (um2, with 600 macros)                      1,181,081      1,173,954
Slack, layout estimate (ps)                      -202           -146
Latest endpoint unrepaired, logic (ps)           -363           -346
Latest endpoint unrepaired, macro pins (ps)      +749           +516
Report queue, latest endpoint unrepaired (ps)    -224           +1,538
===============================================  =============  =============

The ``sur_wsh`` unit run took 1,754 s with two threads on a loaded machine, past the 900 s limit per run of ``make
synth``, so it was given a limit of 3,000 s on the make command line. The full-size run needs more than 10 GB of
memory with the reports.

Checks not run
--------------

- Coverage is not in CI, and ``make coverage`` has not run to the end. The Verilator build of the gate makes about
  120 MB of C++ per parameter set, which took over 16 minutes of processor time to compile at the layout sizes,
  and the suite's top-level tests use eight parameter sets. The target's build ran at 230 cycles per second of
  processor time (``top_sanitizer``, 9,250 cycles in 40 s), so the init sweep alone takes about 36 s of every run,
  and the target is estimated at well over the 15 minutes that CI can give it on eight cores. The figures are in
  the test plan (section Coverage).
- The best coverage figures so far come from two runs at the layout sizes with a symbol table of 1,024,
  ``top_sanitizer`` and ``top_reasons``, both passed, merged with the unit tests ``mem_crc`` and ``mem_ecc``:
  85.7% of line points (538 of 628), 77.8% of branch points (1,010 of 1,298) and 85 of 213 cover bins. These are
  not figures of ``make coverage``, and the other top-level tests have not run under Verilator at reduced sizes.
  Every toggle point of ``sur_crc32`` and ``sur_ecc_enc`` was hit in the unit tests. Those two modules are XOR
  networks of continuous assignments, which have no line or branch points, and the constant functions that shape
  them are excluded with their reasons in ``dv/tb/coverage_exclude.tsv``.
- ``make formal`` proves five of its seven properties in full (SECDED, the report queue, the free list, the
  allocator and the drain of the event queue). The table read is proved only to depth 14 and the verdict at c24
  to depth 27 (test plan, section Property proofs), because PDR did not decide them within 15 and 20 minutes.
  Egress order under backpressure, the bound of a gate cancel after its order's c24, one alarm per event that is
  not applied, and the depth of the report queues against the launch stall have no proof and are checked in
  simulation only.
- Layout (``make pnr``), equivalence checks of netlists and gate-level simulation have no make target yet and were
  not run.
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- CI time. The aim is half an hour for all of CI and 20 minutes for lint, test, elab and the mutants on eight
  cores. The figures of the last full run are in the tools README (section Run times). Every top-level run compiles
  its own build, because the expected CRCs come from zlib through DPI-C and the simulator keeps no shared build of
  a design with DPI-C code. A shared build would save about 7 s of processor time per run. The init sweep takes
  about 8,200 cycles even at reduced sizes, because ``tb_top`` does not size the wash store.
- ``top_long`` and ``top_evt_random`` still read every position back through the control port, one table command
  at a time. The memory models offer error injection but no read of a table word by its address, so the
  end-of-run checks cannot yet compare the tables through the models.

Weaknesses
----------

- A double-bit error in an INDEX way that a write of an operation ahead replaced still rejects a lookup with
  ``ECC`` in ``sur_wot``, where the specification (section Words an operation uses) says such a word decides
  nothing. The index ways would need the overtaking tracked per way of both key buckets in the snoop.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- While the free list of ``sur_wot`` reports a run of double-bit entries, one a cycle, its FIFO is served ahead of
  the other report sources, so their reports wait and order ingress stays stalled until the run ends. The run is
  bounded by the length of the list. ``eccmerge_all_sources`` covers it at unit level only.
- A scrub walk can stop under full load, and the specification says so (section Scrub). A key that every operation
  writes holds its bank of a ``sur_tbl`` in every cycle, a REF_PRICE in every event slot holds the reference words
  of SYMBOL, and a free list that stores or reads ahead a token in every cycle leaves its walk no cycle. No pass
  ends while that lasts. A full pass at rest takes about 49,200 cycles at full size, set by the 16,384 words of
  ACCOUNT and SYMBOL, so the scrub tests spend most of their time waiting for passes.
- The notice queue passes fewer notices than the report queues send. In ``top_ecc_stall`` the reject stream was
  always ready and carried no verdict, yet 492 of the 1,536 single-bit notices were dropped and counted in
  ``NOTICE_DROPS``, about one notice leaving every two cycles of the burst. The specification allows the drop but
  does not give the rate, and the model does not predict which notices are lost.
- A retired handle stays out of the allocator until reset (as specified), so every retire of an order still held
  costs one handle.
- The outside reviews of the event path (design review, sections Outside review of the event reconciler and
  Outside review of the wash, lock and verdict sides of an event) did not read the tables and report queue of
  ``sur_wsh`` (``sur_wsh_tags``, ``sur_wsh_loc``, ``sur_wsh_pay``, ``sur_wsh_ecc``), nor ``sur_thr``.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- The assertions of ``sur_rec_ram`` start at the first falling edge of its reset. The unit testbenches of
  ``sur_map``, ``sur_arith`` and ``sur_rec_ram`` hold the reset low from time zero, so those assertions run only in
  the top-level tests. Starting them at the first clock edge in reset instead makes ``map_scrub`` fail on ``a_lap``,
  because that test forces the lap outputs of the tables.
- ``sur_wot.v`` keeps 625 lines after its split into stage modules, nearly all of them the named port connections
  of those modules. The other large files (``sur_vdt.v``, ``sur_wsh.v``, ``sur_map.v`` and ``sur_exp_pos.v``) keep
  between 371 and 441 lines of logic when comments, blank lines, port lists and declarations are left out, so they
  were not split.
- The simulator restarted some long top-level runs once after an internal fault and finished them, on a loaded
  machine. The runs passed, and no cause is known.
