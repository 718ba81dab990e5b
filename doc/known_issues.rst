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

- Scrub. ``CTRL.SCRUB_EN`` has no effect. The tables' scrub ports exist and are tested in the table's own unit test,
  but nothing drives them, and ``sur_rec_ram`` has no scrub path at all.
- The free list of handles has no check bits.
- Recovery from a double-bit error without a reset (see Weaknesses).
- ``REASON_COUNT`` counts verdicts only. Alarms and notices have no counters of their own beyond ``ECC_SINGLES``,
  ``ECC_DOUBLES`` and ``NOTICE_DROPS``.
- The reference model of the top-level testbench does not model the scrub, and it does not predict drops at a full
  notice queue. It expects ``NOTICE_DROPS`` to stay 0, so a test that holds the reject stream while many alarms are
  raised fails with a message that says so.

Targets measured in part
------------------------

- Events in every other slot. ``top_long`` runs its 100,000 orders with the exchange model sending a beat in at most
  every other cycle, and it sent 60,671 beats in 201,253 cycles, about three in every ten cycles, so not every slot
  that the orders leave free carries an event. The gate held no ingress stall in that run. A full-rate stream of
  orders with an event in every free slot has been run only at unit level, in ``vdt_frame`` (about 3,800 events
  between back-to-back orders, every verdict at c24), and as the burst of ``top_evt_watermark``.

Tests not written
-----------------

- Planned test M2 of the test plan (a close followed by a new order with the same key at every distance from 1 to 12
  slots) has no directed test. ``wot_random`` mixes closes and new orders two cycles apart, but not on one key at
  every distance.

Timing
------

``make synth`` misses the 3,125 ps clock at the slow corner on the synthesis tool's own estimate of the layout, at
full size, by 106 ps. That is the run ``full`` at the commit that brought the event reconciler in, with 3.25 million
cells, 627,498 registers and 4,695 macros in 14.1 mm2. The failing path runs inside ``sur_thr`` from the order two
ahead at P10 into the repeat-window flag that P8 registers (``u_thr.base10_q[175]`` to
``u_thr.write_base_repeat8_q``), and the next two paths of the run are also in ``sur_thr`` (+80 and +92 ps). The
throttle unit had two attempts at its critical path before, from -124 ps and from -120 ps, and its best full-size
figure was a 101 ps miss on the neighbouring bucket-level path. The event reconciler's own paths have +65 ps or more
(``sur_wot``, from the allocator into the applied event record). Synthesized alone, ``sur_thr`` met the clock with
+74 ps, so the miss comes from the wires of the full chip. The next step is to register the deficit difference and
the repeat compare of each candidate word one stage earlier.

In the unit runs after the event reconciler landed, ``sur_evt`` met with +186 ps, ``sur_map`` +42 ps, ``sur_arith``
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
Latest macro pin                   ``full``      -1,080       +691
=================================  ============  ===========  ==========

The "before" figures are of the gate without the wash matcher and the throttles. The "after" figures of the two
paths come from runs of the same flow on the same logic with the macro endpoint report widened to 30,000 endpoints,
because the standard report of 400 endpoints no longer reaches them, and the full-size latest macro pin is that of
the last full run, with the event reconciler. Layout, which buffers the remaining wide nets, has not been run.

Checks not run
--------------

- Layout (``make pnr``), equivalence checks of netlists and gate-level simulation have no make target yet and were
  not run. The reduced-size build was about 970,000 cells before the wash store joined it, far above what one layout
  run takes, so layout will need to go unit by unit.
- Formal proofs of the gate's properties are not written. Only the equivalence proofs of mutants run
  (``make mutants-eqy``).
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- CI time. On a clean clone, ``make lint test elab`` took 19 minutes on this machine with eight cores, against the
  aim of ten minutes, and ``make mutants`` with ``make mutants-eqy`` 15 more. Every top-level test builds the whole gate again (about
  30 s each), and the full-size tests ``top_long`` (12 minutes, most of it reading back 17,113 positions one table
  command at a time), ``top_place_orders``, ``top_model_check`` and ``top_random`` take five to twelve minutes each.
  ``make mutants-eqy`` runs its eleven proofs side by side, and the proof of M031 sets its length.
- Line and branch coverage runs outside CI (``make coverage``, about 25 minutes, most of it the C++ build). Its
  one run so far measured 84.6% of Verilator's line and branch points of the RTL (1,008 of 1,191) and 133 of 290
  cover bins, from ``top_sanitizer``, ``top_reasons``, ``top_random`` and ``top_review``. ``top_ecc`` timed out at
  600 s under Verilator and is missing from that figure, and ``top_full`` needs a build of its own and was left
  out. ``sur_crc32`` and ``sur_ecc_enc`` show no points hit although the design uses both, which has not been
  looked into.

Weaknesses
----------

- Each unit reports at most one ECC finding per cycle. ``sur_wot`` reads up to ten words in a cycle, so under
  several simultaneous single-bit errors a single-bit report can be lost and ``ECC_SINGLES`` undercounts. Double-bit
  reports are kept ahead of single-bit ones, and a checker assertion flags a lost double.
- A double-bit error in a word that software cannot rewrite (exposure, positions, index, order records, wash store,
  BUCKET) keeps rejecting every order that uses the word until an operation rewrites it or the gate is reset,
  because no scrub or table write repairs it.
- Six units now report ECC findings to ``sur_csr_ecc`` on six ports, each holding its reports in its own way (see
  the design document, ECC reports). One shared report path would serve all of them.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- ``sur_vdt`` takes alarms and notices into its notice queue through a one-entry hold register. When a held beat,
  a notice of ``sur_csr_ecc`` and an event alarm meet in one cycle, one of them is dropped and counted in
  ``NOTICE_DROPS`` although the queue is not full. It takes such a meeting in two cycles running, which needs a
  burst of memory errors during a burst of alarms. A queue with two pushes a cycle would remove it.
- ``sur_wot.v`` holds about 1,000 lines, most of them the wiring of its stages and of the event path, which lives in
  ``sur_wot_event`` and ``sur_wot_evcheck``. The view that events apply was kept in ``sur_wot`` itself.
- The changes that the event reconciler made to the plan (design review, section Event reconciler) were found and
  checked by the team that designed it. They have not had a review by someone outside that design.
- ``sur_wsh.v`` holds about 735 lines of logic, past the split point of about 600. The unit's decision, view,
  match, tag and location parts are already modules of their own.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- ``sur_exp`` reports an ECC error on a word that was rewritten while its read was in flight, although the
  operation uses the forwarded value. The count can then exceed the specification's, which counts errors only in
  words an operation uses.
- At reduced table sizes ``sur_exp`` does not know ``SYMBOLS``, so an order whose symbol lies between ``SYMBOLS`` and
  16,383 still reads positions, and a double-bit error found there gives ``ECC`` where the specification says the
  word is not used.
- ``sur_csr`` delays an AXI4-Lite read while its reason-counter queue is backed up, and holds writes to ``TBL_ADDR``
  and ``TBL_DATA`` while a table command waits to launch, up to the length of the init sweep.
