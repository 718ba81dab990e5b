Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

- ``top_tbl_writes``: its check that writes to ``TBL_ADDR`` and ``TBL_DATA`` wait while a command is busy
  (``hold_while_busy``) follows the rule that the specification dropped (section Table commands). ``sur_csr`` now
  answers those writes at once, and seed 1 fails on that check alone, with its two errors. The testbench check has
  yet to follow the new rule.

``make mutants`` fails on two rows of the mutant table that survive their tests.

- M078 breaks the OR of the stall requests in ``sur_top`` so that a write-buffer stall of ARITH or of MAP alone
  no longer holds launches. No test fills either write buffer to its stall mark, so a test is needed that drives
  SYMBOL or MAP table writes at full rate behind reads of the same banks.
- M079 breaks the AND of the init flags in ``sur_top`` into MAP's flag OR the others. MAP and ARITH end their
  sweeps last and together in ``top_reset`` and ``top_full``, whose account and symbol tables have the same
  depth, so the new assertion ``a_sweep_all`` (no stream port ready before every table has swept) does not fire.
  A top-level test with fewer symbols than accounts is needed.
- ``top_axil``: ``sur_csr`` still holds table-register writes while a command is busy. A ``TBL_ADDR`` write taken at
  cycle 27, with an ACCOUNT write held busy by the init sweep, was answered at cycle 8,209 (bound 16), and the
  ``TBL_CMD`` written after it was then taken instead of refused. A ``TBL_DATA[0]`` write of 0xDEAD0002 while an
  EXPOSURE read was busy behind 60 reference prices was answered ``OKAY`` 65 cycles after its handshake, where
  ``SLVERR`` within 16 cycles is expected, and ``TBL_DATA[0]`` then read 0xDEAD0002 instead of the 0x12345678
  written before the read.
- ``top_tbl_writes``: the same hold. ``TBL_DATA`` written while an EXPOSURE write was busy was answered 68 cycles
  after its handshake, after ``BUSY`` had cleared, where ``OKAY`` within 16 cycles while busy is expected.

Features not built
------------------

None of the specification at present. The reference model does not model the scrub rate that the specification
gives (section Scrub): it treats ``SCRUB_PASSES`` as unknown and waits for the passes it needs. No test measures
that rate.

Targets measured in part
------------------------

- Events in every other slot. ``top_long`` runs its 100,000 orders with the exchange model sending a beat in at most
  every other cycle, and it sent 60,671 beats in 201,253 cycles, about three in every ten cycles, so not every slot
  that the orders leave free carries an event. The gate held no ingress stall in that run. A full-rate stream of
  orders with an event in every free slot has been run only at unit level, in ``vdt_frame`` (about 3,800 events
  between back-to-back orders, every verdict at c24), and as the burst of ``top_evt_watermark``.
- The scrub under traffic. ``top_scrub_traffic`` runs 800 orders back to back with the exchange model answering in the
  free slots and the scrub on, with no ingress stall in 1,600 offered cycles, but not the 100,000-order run.

Timing
------

``make synth`` misses the 3,125 ps clock at the slow corner on the synthesis tool's own estimate of the layout, at
full size, by 97 ps. That is the run ``full`` at commit 7b7505c, with the scrub walks, the report queues and the
recovery writes, at 3.71 million cells, 701,508 registers and 4,695 macros in 14.2 mm2 (the scrub and the queues
added about 460,000 cells and 74,000 registers). The failing path runs from the wash unit's stage register
``u_wsh.st_op[1100]`` into the session bucket of the order at P9 in ``sur_thr`` (``u_thr.own_session9_q[32]``), and
the next paths are the repeat-window flag in ``sur_thr`` (+9 ps), a cancel decision in ``sur_wsh`` (+22 ps) and a
bucket level in ``sur_thr`` (+36 ps). The reason counters of ``sur_csr`` have since moved from two
fakeram7_256x32 macros into about 2,300 flops, and a table command keeps a 528-bit copy of ``TBL_ADDR`` and
``TBL_DATA``, neither of which that run includes. The throttle unit had two attempts at its critical path before,
from -124 ps and from -120 ps, and its best full-size figure until this run was a 101 ps miss. Timed as written, with no
buffers, the new report queue of ``sur_wot`` misses by 60 ps from the index error flags into its 256 entries (342
endpoints), and the lock table's write-buffer drain in ``sur_map`` by 57 ps. Both meet on the layout estimate. The
next step for ``sur_thr`` is to register the deficit difference and the repeat compare of each candidate word one
stage earlier. Only the full-size run was made at this commit.

The lock table's drain path has been mended in the RTL since, and the ``sur_map`` unit run (``make synth
SYNTH_RUNS=sur_map``) measured it as follows. The path ran from the lock read address at P6 through the write buffer's
address lookup and the bank grant into a load enable on every bit of the drain register. The write buffer now takes
the drained word straight from its entry (Surin-PTR microarchitecture, section The banked table, sur_tbl), and
``sur_map`` no longer gates the lock write with ``vdt_commit_p11``, which the unit run had timed as a late input.

=====================================  ===========  ===========  ===========
Figure of the ``sur_map`` unit run     At 895842a   Enable only  Both
=====================================  ===========  ===========  ===========
Unrepaired, logic (ps)                 -205         -55          +165
Layout estimate (ps)                   +52          +74          +140
Cells                                  58,411       58,610       57,168
=====================================  ===========  ===========  ===========

At 895842a the latest unrepaired endpoints were the lock table's bank pins (-205 ps) and drain register (-147 ps),
both from ``vdt_commit_p11``. With the enable alone, the drain register missed by 55 ps from the read address
(``key_at[6]``), close to the 57 ps of the full-size run, which names that path only by its end. The write-buffer
change touches every ``sur_tbl``. The ``sur_exp`` unit run went from -59 ps to +101 ps on the estimate and from -305
ps to +95 ps unrepaired. The ``sur_tbl`` unit run, whose read port is an input with a budget of 30% of the period,
went from +27 ps to +1 ps on the estimate and from -14 ps to -157 ps unrepaired, into its bank pin registers from
``rd_en``. In the units that port is driven from registers through a few gates. These figures come from the unit runs
of ``make synth`` (``SYNTH_RUNS`` set to ``sur_map``, ``sur_exp`` or ``sur_tbl``) on the sources of each column. The
other unit runs and the full-size run were not repeated.

In the unit runs at the commit that brought the event reconciler in, ``sur_evt`` met with +186 ps, ``sur_map`` +42 ps, ``sur_arith``
+209 ps, ``sur_wot`` +103 ps and ``sur_exp`` +30 ps, and ``sur_wsh`` alone missed by 24 ps from its
``vdt_commit_p11`` input, which the unit run times against an input budget while the full chip drives it from a
register. The other unit runs and the reduced-size run (``syn/layout_params.f``) did not finish within the 900 s
limit of ``make synth`` on a machine that was busy with other runs, so they have no figure at this commit. The
``sur_csr`` run alone was made again at commit 696084a, with the reason counters in flops, and met with +215 ps
(microarchitecture, section Register file, sur_csr). The full-size and the other unit runs were not repeated for it.

At 895842a the ``sur_wsh`` unit run missed by 295 ps on the estimate, from ``vdt_commit_p11`` through the commit mux
at P10 to the output ``wsh_dbe_p10``. That path goes from an input to an output, so the run timed it against both
budgets of 30% of the period. In the chip both of its inputs come from registers, so the unit run now reads
``syn/sur_wsh.sdc``, which gives ``vdt_commit_p11`` 15% of the period (the commit register of ``sur_vdt``) and
``wot_token_p11`` 20% (two token registers of ``sur_wot`` behind one mux). With the first budget alone the run missed
by 5 ps, from ``wot_token_p11`` through the WASH_LOC view to ``wsh_dbe_p10``. With both, ``make synth
SYNTH_RUNS=sur_wsh`` meets with +34 ps, on the same path. The output budget of ``wsh_dbe_p10`` is unchanged, and the
loop that it closes in the chip, through the commit of ``sur_vdt`` and back, is timed only by the full-size run, which
was not repeated. Unrepaired, the run went from -396 ps to -444 ps, from the inputs at P0 and P2 into the write
buffers of WASH_LOC and the wash tags, whose budgets the constraints leave alone. The run took 1,754 s with two
threads on a loaded machine, past the 900 s limit per run of ``make synth``, so it was given a limit of 3,000 s on the
make command line.

Every macro pin of a ``sur_tbl`` table is driven by a flop, with one enable, write and address register per row of
macros. Timed as written, with an ideal clock and no buffers added, the two paths that used to miss at macro pins
are the write address and enable of the order records in ``sur_wot`` (from the handle allocator through
``sur_wot_store`` into the table's write lookup, then a 48-load enable net) and the position tables' write set in
``sur_exp``. Their slack, and the latest macro pin of each run, is as follows.

=================================  ============  ===========  ==========
Figure                             Run           Before (ps)  After (ps)
=================================  ============  ===========  ==========
Order-record write in ``sur_wot``  ``sur_wot``   -1,408       +2,480
Position write set in ``sur_exp``  ``sur_exp``   -1,144       +2,372
Order-record write in ``sur_wot``  ``full``      -1,080       > +2,372
Position write set in ``sur_exp``  ``full``      -954         +2,372
Latest macro pin                   ``sur_wot``   -1,408       +1,056
Latest macro pin                   ``sur_exp``   -1,144       +2,372
Latest macro pin                   ``full``      -1,080       +89
=================================  ============  ===========  ==========

The "before" figures are of the gate without the wash matcher and the throttles. The "after" figures of the two
paths come from runs of the same flow on the same logic with the macro endpoint report widened to 30,000 endpoints,
because the standard report of 400 endpoints no longer reaches them, and the full-size latest macro pin is that of
the run at 7b7505c: the address of the reference words in ``sur_arith``, which the REF_PRICE write now shares with
the scrub walk through a mux in front of the macro. Layout, which buffers the remaining wide nets, has not been run.

Checks not run
--------------

- Layout (``make pnr``), equivalence checks of netlists and gate-level simulation have no make target yet and were
  not run. The reduced-size build was about 970,000 cells before the wash store joined it, far above what one layout
  run takes, so layout will need to go unit by unit.
- ``make formal`` proves five of its seven properties in full (SECDED, the report queue, the free list, the
  allocator and the drain of the event queue). The table read is proved only to depth 14 and the verdict at c24
  to depth 27 (test plan, section Property proofs), because ABC's PDR did not decide them within 15 and 20
  minutes. The whole run took 15.5 minutes on two jobs, against the aim of five, on a machine with a load of
  about 40 on its eight cores. The report queue ran out of the 600 s limit of that run and passed alone in 459 s,
  and the limit is now 1,200 s. Egress order under backpressure, the bound of a gate cancel after its order's
  c24, one alarm per event that is not applied, and the depth of the report queues against the launch stall have
  no proof and are checked in simulation only.
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- CI time. On a clean clone, ``make lint test elab`` (212 tests) took about 25 minutes on this machine with eight
  cores, against the aim of ten minutes, and ``make mutants`` with ``make mutants-eqy`` about 15 more. Every
  top-level test builds the whole gate again (about 30 s each). ``top_long`` takes 13 minutes, most of it reading
  back 17,113 positions one table command at a time, the other full-size tests (``top_place_orders``,
  ``top_model_check``, ``top_random``) five to ten minutes each, and the two scrub tests about four minutes each,
  most of it waiting for scrub passes. ``make mutants-eqy`` runs its sixteen proofs side by side, and the proof of
  M031 (about 14 minutes) sets its length.
- CI time. The aim is 20 minutes for lint, test, elab and the mutants on eight cores. On a clean clone, ``make lint
  test elab`` (212 tests) took about 25 minutes and ``make mutants`` with ``make mutants-eqy`` about 15 more, when
  every top-level run still built the gate on its own. The runs of one testbench and parameter set now share one
  build, which saves about 7 s of CPU per top-level run, but most of a top-level run is simulation. The init sweep
  alone takes about 8,200 cycles even at the reduced sizes, because the wash store is not sized by ``tb_top``, and
  costs about 30 s of CPU in every run (``top_event_port`` took 34 s of CPU from a shared build). ``make test`` has
  not been timed on an idle machine since. Its run with ``JOBS=4`` on a machine loaded to about 40 is in the tools
  README, section Run times. ``top_long`` sets the length of ``make test``, and ``make mutants-eqy`` is set by the
  proof of M031 (about 14 minutes), so the aim is not met.
- ``top_long`` and ``top_evt_random`` still read every position back through the control port, one table command at
  a time, now without random delays on the port. The memory models offer error injection (``inject()``) but no read
  of a table word by its address, and where a word lies among the banks and macro tiles is decided in the RTL, which
  the testbench does not rely on. A read function beside ``inject()`` in the RAM wrappers would let these checks
  compare the tables through the models, with ``top_tbl_writes`` and the other directed tests still reading through
  the control port.
- The scrub tests (``top_scrub_tables``, ``top_ecc_multi``, ``top_reset_scrub`` and, with more handles,
  ``top_scrub_traffic``) already run at reduced sizes for every table that ``tb_top`` can size, and were left as
  they are. Each pass still walks the full-size wash store, which ``tb_top`` cannot size.
- The top-level tests ``top_ecc``, ``top_scrub_traffic`` and ``top_wash_s5`` ran past their limits of 600 s, 600 s
  and 1,200 s after the write-buffer change, on a machine with a load average of 30 to 40 on eight cores, and the
  simulator restarted ``top_wash_s5`` and ``top_ecc`` once after an internal fault (it did the same for
  ``wsh_same_key`` before the change). With longer limits all three passed, ``top_scrub_traffic`` in 1,710 s, ``top_wash_s5`` in 1,538 s
  and ``top_ecc`` in 3,108 s.
- Line and branch coverage runs outside CI (``make coverage``, about 25 minutes, most of it the C++ build). Its
  one run so far measured 84.6% of Verilator's line and branch points of the RTL (1,008 of 1,191) and 133 of 290
  cover bins, from ``top_sanitizer``, ``top_reasons``, ``top_random`` and ``top_review``. ``top_ecc`` timed out at
  600 s under Verilator and is missing from that figure, and ``top_full`` needs a build of its own and was left
  out. ``sur_crc32`` and ``sur_ecc_enc`` show no points hit although the design uses both, which has not been
  looked into.

Weaknesses
----------

- A double-bit error in an INDEX way that a write of an operation ahead replaced still rejects a lookup with
  ``ECC`` in ``sur_wot``, where the specification (section Words an operation uses) says such a word decides
  nothing. The rule is built for the order record and pending word, exposures, positions, the wash store and the
  buckets. The index ways would need the overtaking tracked per way of both key buckets in the snoop.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- ``sur_wot.v`` holds about 1,200 lines, most of them the wiring of its stages, of the event path (which lives in
  ``sur_wot_event`` and ``sur_wot_evcheck``), of the report queue and of the retire and index clear. Without
  comments, blank lines, port lists and declarations it keeps 638 lines, 327 of them named port connections of its
  instances. The other large files stay under the split point of about 600 lines of logic by the same count, in
  which statements, instances with their connections and declarations with an assignment are logic.

  =================  ======  ======================  =====
  File               Lines   Ports and declarations  Logic
  =================  ======  ======================  =====
  ``sur_vdt.v``      864     297                     371
  ``sur_wsh.v``      845     277                     434
  ``sur_map.v``      833     269                     441
  ``sur_exp_pos.v``  763     252                     394
  =================  ======  ======================  =====

- The report queue of ``sur_wot`` holds 256 entries of flops with 14 write ports, because it is sized to take
  every finding that the operations in flight can bring when all of their words are in error at once. A queue per
  source would need no crossbar.
- The scrub of a ``sur_rec_ram`` takes at most one address every three cycles, so a full pass at full size takes
  about 49,200 cycles at rest, set by the 16,384 words of ACCOUNT and SYMBOL. The scrub tests of the top-level
  testbench spend most of their three minutes waiting for passes.
- A scrub walk can stop under full load, and the specification says so (section Scrub). A key that every operation
  writes holds its bank of a ``sur_tbl`` in every cycle, a REF_PRICE in every event slot holds the reference words
  of SYMBOL, and a free list that stores or reads ahead a token in every cycle leaves its walk no cycle. No pass
  ends while that lasts. A walk that must progress would need a cycle or a bank set aside for it now and then.
- A retired handle stays out of the allocator until reset (as specified), so every retire of an order still held
  costs one handle.
- The outside reviews of the event path (design review, sections Outside review of the event reconciler and
  Outside review of the wash, lock and verdict sides of an event) did not read the tables and report queue of
  ``sur_wsh`` (``sur_wsh_tags``, ``sur_wsh_loc``, ``sur_wsh_pay``, ``sur_wsh_ecc``), nor ``sur_thr``.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- The assertions of ``sur_rec_ram`` start at the first falling edge of its reset. The unit testbenches of
  ``sur_map``, ``sur_arith`` and ``sur_rec_ram`` hold the reset low from time zero and never reset again, so those
  assertions run only in the top-level tests, and not in the ``map_*`` and ``arith_*`` tests. Starting them at the
  first clock edge in reset instead makes ``map_scrub`` fail on ``a_lap``, because that test forces the lap outputs
  of the tables to drive the unit's lap join.
