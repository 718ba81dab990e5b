Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

No test fails.

Features not built
------------------

None of the specification at present. The reference model leaves the scrub rate open: it treats ``SCRUB_PASSES`` as
unknown and waits for the passes it needs.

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
bucket level in ``sur_thr`` (+36 ps). The throttle unit had two attempts at its critical path before, from -124 ps
and from -120 ps, and its best full-size figure until this run was a 101 ps miss. Timed as written, with no
buffers, the new report queue of ``sur_wot`` misses by 60 ps from the index error flags into its 256 entries (342
endpoints), and the lock table's write-buffer drain in ``sur_map`` by 57 ps. Both meet on the layout estimate. The
next step for ``sur_thr`` is to register the deficit difference and the repeat compare of each candidate word one
stage earlier. Only the full-size run was made at this commit.

In the unit runs at the commit that brought the event reconciler in, ``sur_evt`` met with +186 ps, ``sur_map`` +42 ps, ``sur_arith``
+209 ps, ``sur_wot`` +103 ps and ``sur_exp`` +30 ps, and ``sur_wsh`` alone missed by 24 ps from its
``vdt_commit_p11`` input, which the unit run times against an input budget while the full chip drives it from a
register. The other unit runs and the reduced-size run (``syn/layout_params.f``) did not finish within the 900 s
limit of ``make synth`` on a machine that was busy with other runs, so they have no figure at this commit.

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
  ``sur_wot_event`` and ``sur_wot_evcheck``), of the report queue and of the retire and index clear. ``sur_wsh.v``
  (845 lines) and ``sur_exp_pos.v`` (763 lines) are also past the split point of about 600 lines of logic.
- The report queue of ``sur_wot`` holds 256 entries of flops with 14 write ports, because it is sized to take
  every finding that the operations in flight can bring when all of their words are in error at once. A queue per
  source would need no crossbar.
- The scrub of a ``sur_rec_ram`` takes at most one address every three cycles, so a full pass at full size takes
  about 50,000 cycles at rest, set by SYMBOL's 16,384 words. The specification leaves the rate open, but the scrub
  tests of the top-level testbench spend most of their three minutes waiting for passes.
- The notice queue passes fewer notices than the report queues send. In ``top_ecc_stall`` the reject stream
  was always ready and carried no verdict, yet 492 of the 1,536 single-bit notices were dropped and counted in
  ``NOTICE_DROPS``, about one notice leaving every two cycles of the burst. The specification allows the drop but
  does not give the rate, and the model does not predict which notices are lost.
- A retired handle stays out of the allocator until reset (as specified), so every retire of an order still held
  costs one handle.
- The review of the changes that the event reconciler made to the plan (design review, section Event reconciler)
  read the launch rules and the event path of ``sur_wot`` and ``sur_exp`` in full, but not the wash, lock and
  verdict sides of an event (``sur_wsh``, ``sur_map``, ``sur_vdt``).
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- ``sur_csr`` delays an AXI4-Lite read while its reason-counter queue is backed up, and holds writes to ``TBL_ADDR``
  and ``TBL_DATA`` while a table command is busy, up to the length of the init sweep.
