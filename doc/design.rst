Surin-PTR microarchitecture
===========================

Each packet, each event and each table command becomes one operation in a single in-order slot pipeline, and at
most one operation launches per cycle. A packet launches at c2, two cycles after its last beat, and the cycles that
no packet claims carry events, table commands or nothing (see `Event reconciler`_). Each table is read at one
fixed stage and written at one fixed later stage, the same for all kinds of operation, and the tables that are read
and written at different stages are all written at P11. The units merge the writes still in flight between those two
stages into the operations behind them. An operation therefore decides on the state left by all operations launched
before it, and nothing stalls inside the pipeline. This is how the RTL meets the serial rule of the interface
specification (section Launch, timing and serial execution). The fields, codes and rules themselves are in that
specification and are not repeated here.

The work is split across ten units. ``sur_ing`` assembles and sanitizes packets. ``sur_evt`` owns the launch slot,
the state stamp and the event queue, and folds all reasons to hold order ingress into one flag. ``sur_map`` owns the
account, limit and group records and the account locks. ``sur_arith`` owns the symbol records and the price
arithmetic. ``sur_wot`` owns the working-order index, the order records, the pending marks and the handle allocator.
``sur_exp`` owns the exposures and positions. ``sur_wsh`` owns the wash store and decides the wash reasons and the
gate cancels. ``sur_thr`` owns the token buckets, the repeat fingerprints and the kill switches. ``sur_vdt`` merges
the unit results, puts each verdict on its port at c24, sends the gate cancels and owns the output queues.
``sur_csr`` holds the registers, the table commands, the reason counters and the ECC report intake. The stage numbers below are the ``SUR_P_*`` values of ``sur_defs.vh``.

Slot pipeline
-------------

Cycle c0 is the cycle in which the last beat of a packet is accepted, and stage P0 is c2. A packet that fails the
sanitizer launches as kind ``SUR_OP_BAD``, which no unit acts on, so its reject still leaves at c24. Each unit
presents a fail flag and the lowest reason it found at P10, from registers loaded at the end of P9, and ``sur_vdt``
combines them.

.. list-table::
   :header-rows: 1
   :widths: 9 9 82

   * - Cycle
     - Stage
     - Work
   * - c0
     -
     - ``sur_ing`` takes the last beat, continues the CRC of beat 1 over the 28 bytes of beat 2 that it covers,
       decides the framing and ``tuser`` checks, and starts the lot and tick residues from the held first beat.
   * - c1
     -
     - ``sur_ing`` compares the CRC and the sequence number, finishes the field, lot and tick checks and picks the
       lowest reason. A matching sequence number advances at the end of the cycle. The index sets of the client
       key and the original key are hashed from the c1 registers.
   * - c2
     - P0
     - ``sur_evt`` launches the packet ahead of anything else and attaches the stamp. ``sur_map`` reads the
       account and ``sur_arith`` the symbol. ``sur_wot`` reads both buckets of key A (the client key of a new
       order, the original key of a cancel or replace) at the sets that came with the packet. ``sur_exp`` forms the position key and
       its two sets. ``sur_vdt`` pushes the beat fields of the packet into its context queue.
   * - c3
     - P1
     - ``sur_wot`` reads both buckets of key B, the client key of a replace.
   * - c4
     - P2
     - The account record arrives. ``sur_map`` flags an unknown or killed account and reads the limit and group
       records it names. ``sur_arith`` checks the symbol record and its reference, subtracts the reference time
       and price, and starts the market bound on its first multiplier.
   * - c5
     - P3
     - ``sur_arith`` compares the reference age and starts the collar product. ``sur_wot`` compares key A with
       the eight ways, which gives found and handle, and for a new order the taken ways.
   * - c6
     - P4
     - The limit and group records arrive in ``sur_map``. ``sur_arith`` clamps the market bound and registers
       the price or bound that the notional uses. ``sur_wot`` compares key B (the duplicate check and taken ways
       of a replace) and reads the order record and pending word of the handle.
   * - c7
     - P5
     - ``sur_map`` hands the group, policy, limits and long-sale flag to the other units. ``sur_arith`` starts the
       notional product and compares the quantity limit. ``sur_exp`` reads the exposure record and both position
       sets.
   * - c8
     - P6
     - ``sur_map`` reads the lock word and ``sur_arith`` compares the collar.
   * - c9
     - P7
     - The order record and pending word arrive in ``sur_wot``.
   * - c10
     - P8
     - The exposure record and the position sets arrive and are merged with the writes made since their read.
       ``sur_exp`` finds the position key or the free ways and the room under the position limit. ``sur_arith``
       has the product and checks the notional range and limit.
   * - c11
     - P9
     - The lock word arrives. Each unit finds its lowest reason. ``sur_map`` applies the lock write of the operation at P10.
       ``sur_arith`` passes on the notional and the price it used. ``sur_wot`` and ``sur_exp`` work out their
       checks with and without the operation at P10.
   * - c12
     - P10
     - Decision. ``sur_wot``, ``sur_exp`` and ``sur_wsh`` pick their result by ``vdt_commit_p11``, and
       ``sur_vdt`` registers commit, accept, the final reason and the gate-cancel mark. ``sur_wot`` places the index entry, ``sur_exp`` the position entry, and ``sur_map``
       builds the new lock word.
   * - c13
     - P11
     - Commit. All table writes of the operation are issued, with the handle taken or given back, and the
       crossing slots of a cancelling reject are marked. ``sur_vdt`` keeps the tokens and queues the gate cancels.
       Slot table commands return their data.
   * - c14 to c22
     - P12 to P20
     - The result rides a shift line in ``sur_vdt``. Nothing else happens.
   * - c23
     - P21
     - ``sur_vdt`` pops the context, formats the egress or reject beat and loads its output register, or queues
       it behind earlier beats.
   * - c24
     - P22
     - The beat is on the port.

Tables and macros
-----------------

The SRAM macros of the PDK have one read-write port and no write mask, and its register-file macros have one read
and one write port. ``sur_ram_sp`` keeps an array of 4,096 bits or less in flops. It tiles a larger array onto one
SRAM kind, the one whose tiling (macro rows times macro columns times the LEF outline with its 2 um halo) covers the
least area, an earlier kind winning a tie. The upper address bits pick a macro row. ``sur_ram_1r1w`` picks among the
three register-file kinds by the same rule, and ``sur_fifo`` uses it above 4,096 bits with a two-entry prefetch
buffer in front.

A table word carries eight Hsiao check bits per 64-bit lane of data, and so does each free-list entry. Two table
wrappers sit on ``sur_ram_sp``. ``sur_rec_ram`` returns read data two cycles after the request and ``sur_tbl``
three. ``sur_rec_ram`` is a
one-port table for tables that are read and written at the same stage. It is split into two or four banks on the low
address bits only when the depth exceeds 8,192 rows (``ROW_LIMIT``), which keeps its init sweep at 8,192 cycles or
less. ``sur_tbl`` builds one read and one write per cycle out of four banks and serves the tables written at P11.
Its bank depth is a quarter of the table depth.

The tables at full size are these. The word is data plus check bits, and the macros, counted over all banks, are those that
``sur_ram_sp`` or ``sur_ram_1r1w`` pick for the bank shape.

==========  =============  ==========  ===========  ===========================  ======  =====  ========================
Table       Owner          Depth       Word         Organisation                 Read    Write  Macros
==========  =============  ==========  ===========  ===========================  ======  =====  ========================
ACCOUNT     sur_map        16,384      27 + 8       sur_rec_ram, 2 banks         P0      P0     8 fakeram7_2048x39
LIMIT       sur_map        4,096       368 + 48     sur_rec_ram, 1 bank          P2      P2     22 fakeram7_2048x39
GROUP       sur_map        4,096       2 + 8        sur_rec_ram, 1 bank          P2      P2     2 fakeram7_2048x39
SYMBOL      sur_arith      16,384      25 + 8       sur_rec_ram, 2 banks         P0      P0     8 fakeram7_2048x39
Reference   sur_arith      16,384      129 + 24     sur_rec_ram, 2 banks         P0      P0     32 fakeram7_2048x39
LOCK        sur_map        256         64 + 8       sur_tbl, 64 accounts a word  P6      P11    12 fakeram7_256x32
EXPOSURE    sur_exp        16,384      220 + 32     sur_tbl                      P5      P11    64 fakeram7_256x256
POSITION    sur_exp        2 x 16,384  1,268 + 160  2 sur_tbl, 4 ways a word     P5      P11    592 fakeram7_2048x39
INDEX       sur_wot        8 x 8,192   84 + 16      8 sur_tbl, 1 way a table     P0, P1  P11    96 fakeram7_2048x39
ORDER       sur_wot        32,768      384 + 48     sur_tbl                      P4      P11    192 fakeram7_2048x39
Pending     sur_wot        32,768      17 + 8       sur_tbl                      P4      P11    16 fakeram7_2048x39
Free list   sur_wot_free   32,768      32 + 8       sur_ram_1r1w, read ahead             P11    256 fakeregfile_128x64
EXECID      sur_wot_xid    2,048       134 + 24     sur_tbl                      P0      P11    40 fakeram7_256x32
==========  =============  ==========  ===========  ===========================  ======  =====  ========================

The long-sale flag of release 1.1 took bit 26 of the ACCOUNT record. The 35-bit word still fits one column of
``fakeram7_2048x39`` at full size and one of ``fakeram_256x64`` at the 1,024 accounts of the layout runs, the same
macros as before, with four bits to spare in the first. The side code of the fingerprint grew the BUCKET word by
one bit (see `Buckets and fingerprints`_).

An index word holds a valid bit, the 68-bit key and the handle. A position word is one set, four ways of valid bit,
28-bit key, net position, the two open quantities, the locate and the open short. The pending word is described
under `Working-order table`_.

==================  =============  ============  ======================
Array               Owner          Entries       Macros
==================  =============  ============  ======================
Event queue         sur_evt        64 x 258      5 fakeregfile_64x64
Context queue       sur_vdt        32 x 257      6 fakeregfile_32x46
Egress queue        sur_vdt        32 x 292      7 fakeregfile_32x46
Gate-cancel slots   sur_vdt        32 x 608      14 fakeregfile_32x46
Gate-cancel fields  sur_vdt        32 x 49       flops
Reject queue        sur_vdt        32 x 128      flops
Notice queue        sur_vdt        2 x 32 x 128  6 fakeregfile_32x46
Reason counters     sur_csr_count  72 x 32       flops
==================  =============  ============  ======================

The wash store and the BUCKET table are listed in their units' sections below. The full-size run of synthesis
has 4,697 macros in all (see `Area and timing after synthesis`_).

The banked table, sur_tbl
-------------------------

The bank of a word is the XOR of the 2-bit slices of its address, and its row is the address above the low slice. On
random keys the read and the write of a cycle fall in the same bank one time in four. In each cycle the banks are
granted in this order: the read, the direct write, one buffer drain per bank, a scrub write-back, a scrub read. A
write goes straight to its bank unless the read holds that bank or its address is already parked. Then it is parked
in the write buffer, or rewrites its parked entry.

The write buffer has 32 flop entries (``SUR_TBL_BUF``) with a CAM on the address and one entry per address, so a key
that repeats on order after order (one account, one symbol) takes one entry only. Each bank that the read and the
direct write leave free drains one entry of its own bank per cycle, round robin. A read looks the buffer up in its
first cycle. A hit takes the buffered word and leaves the bank free to drain. An entry still hits in the cycle of
its drain and the bank holds the word from the next cycle, so a read returns all writes issued in earlier cycles. It
does not return a write issued in its own cycle, and the units cover that case themselves.

Each bank's next drain is picked a cycle ahead into a one-hot register, and the bank takes the row and word straight
from that entry. A write that rewrites the entry loads the entry, so the bank always gets the newest word. The bank
grant comes late in the cycle, after the read lookup, and it only decides whether the offer moves on to the next
pick. We used to copy the picked word into a drain register, and then the grant steered a load enable for every bit
of it, which put the read lookup, the grant and that wide enable into one path. That path made the lock table of
``sur_map`` miss the clock when timed without buffers (Known issues, section Timing).

The read address comes late in the request cycle, and the two buffer lookups behind it are the deepest logic of the
cycle. Every bank pin, drain grant and park is therefore built from the bank selects of the read and the write,
with the read hit and the write hit applied in the last gates. The buffer works out its occupancy and stall for each
of the four outcomes of the two lookups, reading the stall off thresholds of the count register, and the hits pick
one. Each bank keeps the address of its offered entry in a register for the rewrite compare, and the lowest free
entry takes every write's address and word, so the late park only sets its valid bit.

Read data comes three cycles after the request (``SUR_TBL_RD_LAT``). The first cycle is the buffer lookup and the
bank grant, which go into registers in front of the macros, so that every macro pin is driven by a flop. Each row of
macros has its own enable, write and address registers, which keeps a flop at a dozen loads or fewer. The second
cycle is the macro access, and the third holds the bank mux, the buffer merge and the SECDED decode into the output
register. Every bank access moves by the same cycle, so the order of reads, writes and drains at a bank is that of
their grants.

When the occupancy that the buffer will have in the next cycle reaches 17 entries, the table raises its stall
request from a register. That is 32 less 14 entries for the late writes (``SUR_TBL_LATE``) and one more for the
cycle in which the request first shows. ``sur_evt`` registers the OR of all stall requests and then holds order
ingress and the launch of events and slot table commands. The operations already admitted still write at P11, at
most once per table each, and the 14 entries take those writes. A stall does not move a verdict, because it acts
only on operations that have not launched. This is the mark of 17 that the interface specification gives (section
Write-buffer stall).

Each ``sur_tbl`` walks its own addresses while ``scrub_en`` is high and ``scrub_hold`` is low. The walk address
is offered to the bank arbiter last, and it is taken when its bank is idle or when the buffer holds the address,
in which case the word is the newest and needs no check. A taken address runs four stages, one more than a read,
through a decoder of its own, and the walk moves on by one, from ``DEPTH - 1`` back to 0 with a ``scrub_lap``
pulse in the next cycle. Words with an error wait in a four-entry queue until their report has left and, for a
single-bit error, until the corrected word has been written into an idle bank. The queue stops the walk while it
cannot take every scrub still in flight. A write-back is dropped when any write to its address was granted from
the cycle after the scrub grant on, parked or direct, and a double-bit word is not written back. A scrub report
takes the ``err_*`` port with ``err_scrub`` set in a cycle without an operation report and without
``scrub_hold``, so it shows one cycle after such a cycle.

Some words are spread over several tables, such as the eight tags of a wash set, one table per way. Their scrub
must read every part in one cycle and give one finding, so the tables can join their walks. ``scrub_ready`` says
that the walk could take its address in this cycle, and the walk takes it only with ``scrub_join``, which the unit
drives with the AND of the ready flags of every table of the word. The decode stage gives this table's flags on
``scrub_part_*`` and takes the flags of the whole word on ``scrub_word_*``. A part is written back only when the
word is single, so a corrected part of a double word stays as it is. With ``SCRUB_REPORTS`` at 0 the table
reports no scrub finding on ``err_*``, and its queue holds write-backs only. Every part of a single word is then
written back, also a clean one, and the unit forms one finding from the result port of the parts. A table on its
own takes its own part flags as the word flags and needs no join (`Walk ports`_).

A second walk can use the same scrub port while ``scrub_en`` is low and ``walk_en`` is high. It has a position
of its own. Whichever walk runs keeps its address in the walk register and the other one waits in a parked
register, and a change of walk swaps the two in a cycle that takes no address, so the scrub always resumes where it
stopped. The second walk reports nothing and corrects nothing. Either walk shows the decoded word on ``walk_data``
in its decode cycle, and the owner can answer in that cycle with ``rewrite`` and a new word, which enters the
write-back queue under the same drop rule as a corrected word. A word with a double-bit error is never rewritten.
When the second walk rewrites a word that has a single-bit error, the error stays: the data bits are written as the
new data XOR the bits that were flipped, and the check bits as the code of those bits XOR the old syndrome, so the
next read finds the same syndrome and corrects to the new data. Only ``sur_thr`` uses the second walk and the
rewrite, for BUCKET (see `Old buckets`_).

The joined walk and the second walk share the decode stage and the write-back queue, and they may meet only in a
table that walks alone. The part flags come from the scrub walk only, so a read of the second walk never counts
as a finding and never asks for the write-back of a corrected word. BUCKET joins no walk. A table whose word
flags come from other tables, or that reports only through the result port, ties ``walk_en`` and ``rewrite``
low, and the checker of the table asserts both rules.

Walk ports
~~~~~~~~~~

Most tables join no walk and have no second walk. They set ``SCRUB_ALONE`` to 1 and leave the ports of both
open, and the table then uses the values in the second column. BUCKET walks alone too, but it needs the second
walk, so it keeps ``SCRUB_ALONE`` at 0, ties ``scrub_join`` high and feeds ``scrub_part_*`` back into
``scrub_word_*`` itself. The tag and payload tables of the wash store join a word and tie ``walk_en`` and
``rewrite`` low.

=====================  ==================================  ===============================================
Port                   With ``SCRUB_ALONE`` at 1           With ``SCRUB_ALONE`` at 0
=====================  ==================================  ===============================================
``scrub_join``         open, taken as high                 AND of ``scrub_ready`` of the word, or high
``scrub_part_*``       open, fed back to the word flags    flags of this table's part
``scrub_word_*``       open                                flags of the whole word
``walk_en``            open, taken as low                  second walk while ``scrub_en`` is low
``walk_data``          open                                decoded word of either walk
``rewrite``            open, taken as low                  rewrite of the decoded word
``rewrite_data``       open                                new word of the rewrite
=====================  ==================================  ===============================================

``SCRUB_ALONE`` is set in LOCK, EXPOSURE, POSITION, INDEX, ORDER, the pending table, EXECID and WASH_LOC. The
checker of the table reads the values that the table uses, so its rules hold for both settings, and the
``tbl_*_alone`` unit tests drive the open inputs against a table with ``SCRUB_ALONE`` set to show that it
ignores them.

Hashed tables and banks
-----------------------

The index, the positions and the wash store place a key by two Toeplitz hashes (``sur_hash``, interface
specification, section Hashing and two-choice placement). Both hashes are linear over GF(2), and so is the bank
fold of ``sur_tbl``, so the bank of a key's set is a linear function of the key as well. A hash can spread
consecutive keys over the sets perfectly and still put them all in one bank. Take the first 64 hexadecimal digits
of pi as the two matrices, for example: the bank of a position set in sub-table 1 at full size then does not
depend on the low five bits of the account, so 32 accounts in a row on one symbol write one bank, and with orders
and fills in every slot that bank's write buffer fills and stalls ingress (``top_dense_traffic``).

``scripts/hash_windows`` therefore picks the matrices from pi by a rule. Walking the fraction in steps of 32
digits, a pair of windows qualifies when, for each table, each sub-table and every W from 6 to 14, 16 consecutive
values of each field that software numbers densely (the low bits of the client order ID, the session, the
account, the symbol and the group) fall on the four banks four times each. Of the first 399 pairs, three qualify,
at digits 833, 4,193 and 11,489, and the script also places the dense key sets of the ``top_fill_*`` tests with
each. We use the pair at digit 4,193, which has the fewest XOR inputs per set bit (at most 16 of the 28 position
key bits and 15 of the 26 wash key bits) and finds no full set with dense keys even at about 1.4 times the
nominal load.

Ingress hashes the two index keys of an order in c1 (``ing_sets_c2``), because a 68-bit key gives XOR trees of up
to 35 inputs, too deep for the cycle in front of the index read at P0. ``sur_exp`` registers the position sets
at P0 and P4 before it uses them, and ``sur_wsh`` hashes the wash key at P2 in front of the tag read. The hash is
linear, so ``sur_wsh`` hashes the symbol apart from the group, which comes late from ``sur_map``, and XORs the two
sets last.

Forwarding
----------

ACCOUNT and SYMBOL are read and written at P0, LIMIT and GROUP at P2. Only the side-channel commands write them, and
those do not launch in a packet's cycle, so an order launched after the command reads the new record in full and one
launched before it the old one. These tables need no forwarding. ``sur_map`` carries the long-sale flag of the
account record it read at P2 down to P5 in three registers, where ``map_long_sale_p5`` meets ``map_limits_p5``. An
order therefore sees a flag and limits that are each exactly as the last ACCOUNT or LIMIT write before its launch
left them.

The other tables are read before P11 and written at P11, and each operation must see the writes of the operations
ahead of it that commit between its read and its decision. The third column counts those operations.

=================  ======  ==========  =========================================================
Table              Read    Ahead       Forwarded in
=================  ======  ==========  =========================================================
INDEX              P0, P1  11 ahead    ``sur_wot_snoop`` at P0 to P10, inserts and removals, by key and bucket
ORDER, pending     P4      7 ahead     ``sur_wot_snoop`` at P4 to P10, by handle
LOCK               P6      5 ahead     ``sur_map`` lock view at P6 to P10, by word
EXPOSURE           P5      6 ahead     ``sur_exp_acc`` at P8 to P10, by account
POSITION           P5      6 ahead     ``sur_exp_pos`` at P8 to P10, by sub-table and set
WASH tags          P2      9 ahead     ``sur_wsh`` at P5 to P10, by sub-table and set (see `Wash matcher`_)
WASH payload       P5      6 ahead     ``sur_wsh`` at P8 to P10, by key
WASH_LOC           P0      11 ahead    ``sur_wsh`` at P3 to P10, by handle
BUCKET             P5      6 ahead     ``sur_thr`` at P8 and P9, by account
=================  ======  ==========  =========================================================

Working-order table
~~~~~~~~~~~~~~~~~~~

``sur_wot`` holds the tables and wires its stages together, and the stages live in modules of their own.

======================  =============================================================================
Module                  Contents
======================  =============================================================================
``sur_wot_launch``      P0: kinds, keys A and B, their buckets and the index read of P0 and P1
``sur_wot_pipe``        P0 to P10: the stage registers, the way compare and the merge of each table
                        read, with one ``sur_wot_snoop`` per stage
``sur_wot_view``        P9: the view with the operation at P10 applied, once per outcome of the commit
                        at P11, and the early close flags for ``sur_exp``
``sur_wot_decide``      P9 to P11: ``sur_wot_view``, ``sur_wot_event`` for execution reports and
                        ``sur_wot_commit`` for orders and table commands, which drives the commit bus
``sur_wot_ecc``         the twelve report sources and their ``sur_ecc_merge``, described under ECC reports
``sur_wot_fields.vh``   the index word, the pending word and the operation fields that ride the stages
======================  =============================================================================

Each stage from P0 to P10 of ``sur_wot`` has a ``sur_wot_snoop``. It holds what the operation has learned so far
(found and handle of key A, found of key B, the taken bits of its eight insert ways, its record and pending word)
and applies the commit at P11 on top. An index write whose key equals key A sets found (insert) or clears it
(removal) and takes the handle from the bus, and one whose key equals key B sets or clears the duplicate flag. An
index write into one of the two insert buckets of the operation, matched on sub-table and set, claims or frees that
way, and an INDEX clear claims the ways it writes. A record or pending write at the handle the operation holds replaces its copy, and an insert of key A brings
its fresh record and an empty pending word. Each hit sets an override flag, so that table data read before the
write does not replace the newer value when it arrives. At P4, where the record is read, the record overrides are
cleared, since the table holds all earlier writes by then.

A cancel or replace does not rewrite its target's 384-bit record. It sets the target's pending word instead (valid,
replace flag and the replacement's handle), which keeps each operation at one write per table. A replace writes the
replacement's record and index entry and the original's pending word. An ORDER read folds the pending word into the
state and link that software sees, and a close clears it.

A short sale (side code 3) is a sell everywhere in ``sur_wot``. The launch decode sets the sell field of the
operation for side codes 2 and 3 and a short field for 3, and an accepted new order or replacement writes both into
its record (bits ``SUR_ORD_SIDE`` and ``SUR_ORD_SHORT``). A cancel or replace compares side codes rather than the
sell bit. The record's code is 3 when its short bit is set, else 2 or 1 by its side bit, so a cancel with side 2 of
a short sale fails ``ORDER_MISMATCH``, and a replace can never change an order's marking. Events leave both bits as
they are, so ``wot_ev_short_p4`` gives ``sur_exp`` the marking of every report's record, fills, closes and replace
acks included, and an ORDER read returns the bit. A retire writes a zero record, short bit included.

Orders are at least two cycles apart, so when an order is at P9 the operation at P10 is never an order. Only a close
there can change the order's result, by removing a key, freeing a way or returning a handle. ``sur_wot`` therefore
registers two reasons at P9, one as read and one with that close applied, and picks at P10 by whether the close
committed. The handle check at P9 counts the take or give at P11 of the same cycle. The allocator keeps the next
token in a spare register, filled from a counter of fresh handles first and from the recycle queue after. The
recycle queue, ``sur_wot_free``, stores each freed token with its check bits and reads two entries ahead. A
corrected entry is used, and a double-bit entry is dropped and reported, so its handle is lost until reset. The free
count that the P9 handle check uses then counts only the tokens that are ready (spare, read-ahead buffer and fresh
counter) while fewer than two are, so that two bad entries at the head never break the promise of a handle made at
P9. A retire never gives its handle to the allocator.

As an example, take a new order N and a cancel C of it launched six cycles later, with N's c0 as cycle 0. N launches
at cycle 2 and C at cycle 8. C reads key A at cycle 8, finds no entry at cycle 11 and issues no record read at cycle
12. N commits at cycle 13, when C is at P5. C's snoop sees N's insert with its key A, takes N's handle, copies N's
new record and clears its pending word. At cycle 17 C is at P9 and finds a live ``SENT`` target whose fields match,
that has no pending mark and that is not an unconfirmed replacement. It commits at cycle 19 by writing the pending word at N's handle, and its CANCEL beat
carries N's token.

As a second example, take two new orders A and B whose keys share their set in sub-table 0, with B launched two
cycles after A. That set has ways 0 and 1 taken, and each key's set in sub-table 1 has three taken ways. Both read
the same bucket contents at their P0. A places itself at P10 in sub-table 0, way 2 (fewer taken ways), and commits
at P11 while B is at P9. B's snoop matches the index write on sub-table and set and marks way 2 taken. Both
sub-tables then have three taken ways, so B takes sub-table 0, way 3, at P10. Without the bucket compare B would
also take way 2 and overwrite A's entry.

Exposure and positions
~~~~~~~~~~~~~~~~~~~~~~

``sur_exp`` reads the exposure record and both position sets at P5. At P8 the read data is merged with the three
writes issued at P11 while the read was in flight, kept in a three-entry history, and with the write issued in this
cycle, the newest winning. At P9 the operation two ahead is at P11, its write is final and its commit is known, so
the base of the checks is either the merged read or that write when it hit the same account or set. The operation
one ahead is at P10 and not yet decided. Each check is worked out on the base without it and on the record that
operation will write if it commits, which is its own registered result picked by the commit at P11, including where
a new position key lands and which ways it claims. An event ahead brings two results of its own, so every version is
worked out for both outcomes of the operation two ahead and picked at the end of P9. Both reasons and both resulting
records are registered, and at P10 ``vdt_commit_p11`` (the commit of the operation now at P11) picks one. The
picked record is written at P11.

The limit checks are the sign of the limit less the value and the deltas, in 68 bits for exposure and 67 bits for
positions, so no sum wraps. An event moves each open side by one three-input add (the reservation, the amount, or
the reservation less the amount, see `Event reconciler`_), and it writes a position only where it finds the key, so
it never claims a way. The close flags ``wot_ev_close_p9`` arrive late in P9, so each of these results is built for
both values of its flag and the flag picks last. The room under the position limit is worked out at P7 from the
low part of the limit less the quantity, whose borrow picks the high part of the limit as is or less one, so no
carry runs across the whole sum.

Short sales
^^^^^^^^^^^

Release 1.1 widens the position record to 288 bits. The signed 48-bit locate and the 48-bit open short follow the
open sell quantity, so a way grows to 317 bits and a set to 1,268 data bits and 160 check bits. At full size
``sur_ram_sp`` now builds each bank of 4,096 words from 2 x 37 ``fakeram7_2048x39`` (592 macros for both
sub-tables), and at the 1,024 sets of the layout and ``pnr/params`` each bank of 256 words from 6
``fakeram7_256x256`` (48 macros). A bank now holds more than 4,096 bits at every depth from 16 sets up, so the
position tables are never built in flops. The new fields travel with the rest of the record through the ECC, the
write buffer, the P8 merge and the chained record, so a fill or a LOCATE command one slot ahead is seen exactly
as a net or open quantity would be.

Side 3 is a sell wherever a side matters (``OPEN_SELL``, ``CREDIT``, ``POSITION``), and it also sets a short flag
that runs down the stage record. An event takes its short flag from ``wot_ev_short_p4`` at P4, as it takes its side.
The two new checks compare the start record of each version with the order's quantity alone, as ``POSITION`` does:

===============  ==============================================================  ==========================
Check            Fails when                                                      Width
===============  ==============================================================  ==========================
``LOCATE``       short sale and locate - open short < *Q*                        50 bits, signed
``LONG_SALE``    side 2, ``map_long_sale_p5`` set and                            67 bits, signed
                 net + open short - open sell < *Q*
===============  ==============================================================  ==========================

The long-sale flag arrives at P5 with the limits and is delayed to P9. Among the reasons of ``sur_exp`` the order is
``ECC``, the exposure reasons, ``POSITION``, ``LOCATE``, ``LONG_SALE``, then ``POSITION_FULL``. Both reasons feed
the same registered pair as before, so the loop at P10 is unchanged. In the full-size run of ``make synth
SYNTH_RUNS=sur_exp`` at eaede9f the worst slack was +44 ps, on the path from ``vdt_commit_p11`` into the P10 record
of ``sur_exp_acc``, which the release did not change, and the decision register ``chain_fail10_q`` had 377 ps of
slack before repair.

The effects follow the open sell quantity. Whatever moves the open sell quantity of a short sale moves its open
short by the same amount: the quantity of an accepted order, the leaves of a close, the part of *q* that a fill's
leaves cover and ``L - L'`` of the second REPLACE_ACK operation. A fill of a short sale also subtracts the whole
*q* from the locate. The locate sum is 50 bits wide and saturates at -2^47 and 2^47-1, so an overfill leaves the
locate below zero. For example, with a locate of 100 and a short sale of 100 working, a fill of 150 leaves the open
short at 0 and the locate at -50, and a LOCATE of +50 then brings the locate to 0, which funds nothing.

The LOCATE command (``SUR_OP_CTL_LOCATE``) runs as a POSITION write does, with the account in ``ctl_addr_p0``, the
symbol in ``ctl_data_p0`` at ``SUR_PW_SYMBOL`` and the delta at ``SUR_LC_DELTA``, which it reads at P9. It adds the
delta to the chained record like a fill, so it never rebuilds a set. The kind alone selects it, because
``sur_exp`` has no ``ctl_table_p0``.

===========================================  ======================================  ======================================
Candidate sets of the pair                   Write                                   Status
===========================================  ======================================  ======================================
Found in a set without a double-bit error    the way, locate + delta                 ``DOUBLE`` when the other set has one
Not found, no double-bit error, a free way   a new way with the delta as its locate  none
Not found, a double-bit error in either set  nothing                                 ``DOUBLE``
Not found, both sets full                    nothing                                 ``NOT_FOUND``
===========================================  ======================================  ======================================

A key seen only in a set with a double-bit error counts as not found. ``SINGLE`` is set as for any command, and
every finding goes to the report queue. An account or symbol out of range gives ``BAD_CMD`` as for a POSITION write.

Locks
~~~~~

``sur_map`` reads the lock word at P6, and the data arrives at P9. Each stage from P6 to P10 compares its word with
the lock write at P11. A hit replaces the stage's view with the written word and clears its error flags, and read
data that lands after a hit is ignored. The operation at P10 writes its word in the next cycle, after the P9 reason
is registered, so ``sur_map`` applies that write at P9 from what it will be. An order writes when any unit found a
double-bit error. The P10 flags say so, and such an order is rejected, so its write does not depend on the commit.
A lock clear always writes, because slot table commands always commit, so the lock write enable comes from registers
and ``vdt_commit_p11`` does not gate it. The bound checker asserts that the commit is set whenever a lock clear
writes. An order sets its account's bit, and a lock clear clears its bit. When the view had a
double-bit error, an order sets the whole word and a lock clear sets all the other bits. A cancel reads its lock
word only so that it can lock the account, so an error in that word neither rejects it nor is reported.

Decision loop
-------------

The operation one ahead commits at P11 in the cycle in which an operation is at P10, and its commit is a register,
``vdt_commit_p11``. That register feeds a two-way mux between registered results in ``sur_exp``, and a mux between
two registered reasons and a nonzero compare in ``sur_wot``. ``sur_map`` and ``sur_arith`` present registered
flags. ``sur_vdt`` ORs the four fail flags, qualifies them with the kind of the operation and registers the commit
for P11. The loop is therefore a register, a mux, a small compare and an OR, and the adds, compares and multiplies
all sit at P9 or earlier, done once for each outcome. Slot table commands always commit, and a packet commits when
it passed the sanitizer and no unit failed it.

Budget
------

Of the 24 cycles, c0 and c1 sanitize, P0 to P11 read, check, decide and commit, P21 formats the beat and P22 is the
port. The nine stages P12 to P20 carry only the result line and are spare. A ``sur_tbl`` read takes three cycles, as
does each of the three multipliers. The exposure and position tables are read at P5 so that their data arrives at
P8, one stage before the checks at P9 (``SUR_P_FORWARD``). The lock word is read at P6 and arrives at P9.

Output queues and credits
-------------------------

Each output stream has an output register. At P21 a beat goes straight into it when its queue is empty and the
register is free or being taken, and into the 32-entry queue otherwise. ``sur_vdt`` keeps the beat fields of each
packet in a 32-entry context queue from P0 to P21. A verdict waits only behind earlier verdicts of its stream, and
no pipeline stage waits on an output.

``sur_vdt`` merges the results of six units at P10 and registers the final reason of each order for P11, where
``sur_thr`` takes its tokens by it. The final reason is the one of the sanitizer reason and all unit reasons that
ranks first, and it is ``NONE`` for an accepted order and for every operation that is not an order. The same reason
rides the result line to the reject beat and the reason counters. These ports were added for the wash matcher and
the throttles.

The rank is the numeric order of the codes, except that ``LOCATE`` (0x33) and ``LONG_SALE`` (0x34) come directly
after ``POSITION`` (0x2A). A small function in ``sur_vdt`` turns each unit's code into a rank once, by moving 0x33
and 0x34 down to 0x2B and 0x2C, the codes from 0x2B to 0x32 up by two, and ``NONE`` to 0xFF. The merge is then a
tree of plain 8-bit compares that carries the code beside its rank. The code of ``sur_exp`` arrives late in the
cycle, so it meets the others only at the last compare. For example, an order that ``sur_exp`` rejects with
``LOCATE`` and ``sur_wot`` with ``INDEX_FULL`` (0x2B) ends with ``LOCATE``, although its code is higher.

=========================  ===  ===========  ===================================================================
Port                       Dir  Width        Meaning
=========================  ===  ===========  ===================================================================
``wsh_fail_p10``,          in   1, 8         Fail flag and lowest reason of ``sur_wsh``.
``wsh_reason_p10``
``wsh_cancel_p10``         in   1            ``sur_wsh`` sends gate cancels if its reason is final.
``thr_fail_p10``,          in   1, 8         Fail flag and lowest reason of ``sur_thr``.
``thr_reason_p10``
``wsh_cancel_mask_p11``    in   16           Crossing slots that get a gate cancel, read with ``vdt_mark_p11``.
``wsh_cancel_slots_p11``   in   16 x 37      Token, session and short bit of each slot (``SUR_GC_*``).
``vdt_mark_p11``           out  1            The order at P11 sends gate cancels, from a register.
``vdt_reason_p11``         out  8            Final reason of the order at P11, from a register.
=========================  ===  ===========  ===================================================================

An order is marked when it is a clean new order or replacement, no unit other than ``sur_wsh`` failed it and
``wsh_cancel_p10`` is set. Every reason of another unit ranks ahead of the wash reasons, ``LOCATE`` and
``LONG_SALE`` included, so the final reason of a marked order is the one of ``sur_wsh``, and an order that another
unit rejects marks nothing. A short sale that fails ``LOCATE`` and crosses a resting buy under CANCEL_OLD is
therefore rejected with ``LOCATE`` and sends no cancel, although ``sur_wsh`` found ``WASH_RETRY``. The checker of
``sur_vdt`` holds the mark to the final reason in both directions. At P11 the mask and slots go into the gate-cancel
queue (``sur_vdt_cancel``), one entry per order, and a flag rides the result line. At P21 the order's side, symbol
and stamp follow into a second queue of the same depth, and both queues are popped together with the entry's last
cancel. A GATE_CANCEL beat gives side 3 when the slot's short bit is set and otherwise the side opposite the
crossing order, which treats side 3 as a sell. An order with an empty mask takes no entry. The head entry is
eligible from the cycle after its P21 push, which is c24 of the order, so its first cancel is on the port at c25 at
the earliest. A cancel enters the egress output register only in a cycle in which the egress queue is empty and no
accepted verdict is at P21, so verdicts always go first. The cancels of one entry leave lowest slot first, one in
each cycle that verdicts leave free.

For example, take both outputs ready, an order marked with three crossing slots whose last beat was taken in cycle
100, and two accepted orders taken in cycles 102 and 104. The marked order's reject is on its port in cycle 124 and
its cancels in cycles 125, 127 and 129, because the two verdicts are on the egress port in cycles 126 and 128.

The slot queue is 32 x 608 bits in 14 register-file macros behind ``sur_fifo``, one more than before the short bits,
and the order queue 32 x 49 bits in flops. The context queue no longer carries the sanitizer reason (32 x 257),
because that reason rides a shift line of its own to P10.

The ingress credit counts the packets launched and not yet at P21, plus one at c2 and one more while a packet is
being assembled or is in c0 or c1. It is granted while that count plus the entries of the egress queue, and that
count plus the entries of the reject queue, are each at most 30. The gate-cancel queue takes its entry at P11, so
its own count is of the packets not yet at P11, again plus those two, and that count plus its entries must also be
at most 30. The credit is a register, so one of the two entries left over covers the packet that completes in the
cycle after it is computed. The other covers one-beat packets in back-to-back cycles, because a packet at c0 and one
at c1 then show as a single ``ing_busy``. With one entry left over, the reject queue of ``vdt_frame`` seed 2 took a
beat while full in its credit-limit phase. Each packet holds an entry in every queue, because its stream and its
cancels are known only at P10. With both outputs ready, about a dozen packets are in flight and the credit stays
granted while the cancels leave as fast as they come. Egress carries at most one beat a cycle, so a stream in which
every order sends 16 cancels is held by the credit to one order every 16 cycles.

Alarms and notices wait in the 64-entry notice queue. A notice of ``sur_csr`` and an event alarm can arrive in the
same cycle, so the queue is built as two banks of 32 that take beats in turn, and both beats of a cycle go in
together. The notice goes ahead of the alarm. Beats leave the banks in the same turn, so they leave in the order
they arrived. A beat is dropped and counted only when the queue already holds 64, counting the notice that went in
ahead of it in the same cycle, so with 63 beats queued the notice is kept and the alarm is dropped. A dropped alarm
still pulses ``vdt_alarm_valid``. Each bank is one entry deeper than it can ever fill, because ``sur_fifo`` would
otherwise build a 32 x 128 bank from flops. A notice enters the reject output register only in a cycle with no
reject beat and an empty reject queue.

``s_ord_tready`` is high while the ingress credit is granted and ``evt_order_hold`` is low. That flag is registered
and is set before the init sweep ends, during a table stall, while the event backlog is 32 or more, and while a
table command is about to starve.

Register file, sur_csr
----------------------

``sur_csr_axil`` catches the write address and the write data in holding registers in either order. The write is
performed in the cycle after both are held, unless the previous write response still waits for ``bready``, and its
response is valid in the next cycle. A read address is taken only while no read response waits, the register is
read in the cycle after, and the response is valid in the cycle after that. No register access waits for a table
command, a counter or the traffic (``wr_done`` is ``wr_req`` and ``rd_done`` is ``rd_start``), so the response
times are fixed.

========  ======================================================================  ==============================
Transfer  Response valid                                                          When
========  ======================================================================  ==============================
Write     2 cycles after the later of the address and data handshakes             the previous response is taken
                                                                                  by then
Write     2 cycles after the handshake of the previous response                   the previous response waits
Read      2 cycles after the address handshake                                    always
========  ======================================================================  ==============================

A master that keeps ``bready`` and ``rready`` high therefore gets every response 2 cycles after its handshakes,
against the ``SUR_AXIL_WAIT`` of 16 cycles that the interface specification allows (section Registers). One cycle
of ``bready`` low can leave the previous response waiting while the next write is taken, and that write's response
then comes 3 cycles after its handshakes. ``make test TESTS=csr_directed`` prints the longest wait it saw with the
master ready, and the checkers of ``sur_csr`` and ``sur_top`` flag any response owed for 16 cycles in a row with
the master ready in every test.

The verdict counters are the part that needed thought. A verdict can be counted in every cycle, because one-beat
packets can arrive back to back, and a read-modify-write counter in single-port SRAM then has no cycle left for
software, so a read or clear queued behind the counts would wait for as long as the burst lasts. The 64 verdict
counters (codes below 0x40, ``LOCATE`` and ``LONG_SALE`` among them) and the eight event alarm counters of
``sur_csr_count`` are therefore flops, about 2,300 of them, each with its own saturating incrementer, so the reason
of a count only picks an enable. A read selects its counter in the cycle after the address is taken, and a clear
writes it in the cycle of the write, so neither waits for the counts. A clear and a count of the same counter in one
cycle leave 1. In the ``sur_csr`` run of ``make synth`` (commit 696084a), the unit meets the clock with 215 ps to
spare on the layout estimate, at 28,323 cells and 5,478 registers, and its latest path lies in the ECC report
intake. The counters' paths have 320 ps unrepaired. With one incrementer shared behind a 64-way mux, the count's
reason had been the unit's latest path, at 69 ps.

A ``TBL_CMD`` write copies ``TBL_ADDR`` and ``TBL_DATA`` (16 and 512 bits) into the command along with its table,
write bit and kind, and the copy drives ``ctl_*_p0`` until the command is done. Software can write ``TBL_ADDR`` at
any time and ``TBL_DATA`` while no read command is busy. The result of a read command loads ``TBL_DATA`` when
``BUSY`` clears, so a ``TBL_DATA`` write during a busy read answers ``SLVERR`` and changes nothing, as does a
``TBL_CMD`` write during any busy command.

Control operations
------------------

``sur_csr`` holds a table command (kind, table, write bit, address and 512 data bits) from its ``TBL_CMD`` write
until ``sur_evt`` launches it and the owning unit reports done. It refuses an unknown table, a write to a
read-only table and an address beyond the full-size depth without launching. An address within the full size but
beyond a reduced build launches, and the owning unit answers with the bad-command bit.

Commands on ACCOUNT, LIMIT, GROUP and SYMBOL take no slot. They ride the ``ctl_*_p0`` side channel with
``op_valid_p0`` low, in any cycle without a packet, beside an event unless the event is a reference price and the
command names SYMBOL. The unit reads or writes the record at that table's stage (P0 or P2) and reports done at P2
or P4. A SYMBOL write stamps the record with ``time_ns`` of its launch cycle. These commands touch no ``sur_tbl``,
so a table stall does not hold them.

Commands on LOCK, EXPOSURE, POSITION, ORDER and LOCATE launch as slot operations of kinds ``SUR_OP_CTL_*`` in a
cycle that no packet or event claims. They pass through the same stages as orders, so they see the state through the
same forwarding, and they always commit. Their data is taken at P11. A lock clear writes the lock word at P11, so
slot commands are held by a table stall like events.

LOCATE (table 14) takes writes only. It launches as ``SUR_OP_CTL_LOCATE`` with ``ctl_table_p0`` at 14, the account
in the address and the delta and symbol in the data, and takes a slot of its own like a POSITION write. A LOCATE
read, or an address at or beyond 16,384, sets ``BAD_CMD`` without a launch. ``sur_exp`` answers the command, and
its ``DOUBLE``, ``SINGLE`` and ``NOT_FOUND`` bits go into ``TBL_STATUS`` as given.

A command that waits is counted from its request. At 253 cycles (``SUR_CTL_STARVE - SUR_LAUNCH_CYCLE - 1``)
``sur_evt`` holds order ingress, so that no packet reaches c2 by the time the count reaches 256. From then on the
command takes the next cycle ahead of queued events, unless a table stall holds a slot command, and a side-channel
command shares that cycle with the event when it can. The stamp counts a command at its launch, and a side-channel
command beside an event counts before that event.

Init sweep
----------

When the internal reset ends, each ``sur_tbl`` and ``sur_rec_ram`` writes zero words, whose check bits are also
zero, one row per cycle into all of its banks at once. Reads and writes are ignored until the table is done. The
sweep takes 8,192 cycles for ACCOUNT, SYMBOL, ORDER and the pending words, 4,096 for LIMIT, GROUP, EXPOSURE and
POSITION, 2,048 for the index and 64 for LOCK. The free list needs no sweep, because the allocator hands out fresh
handles from a counter before it reads the recycle queue. ``sur_evt`` registers the AND of all the done flags as
``STATUS.INIT_DONE``, and only then opens ingress and lets table commands launch.

ECC reports
-----------

A ``sur_tbl`` reports an operation read with a nonzero syndrome from its second read cycle on its ``err_*`` port,
and a scrub finding on the same port with ``err_scrub`` set in a cycle without an operation report. A
``sur_rec_ram`` gives operation findings on its read flags and scrub findings on ``scrub_err_*``. A SYMBOL read
gives one finding however many of its two parts failed, double when either part is double, since ``sur_arith``
ORs the flags of both tables before its queue (see `Scrub`_ for the scrub side). Each unit
decides which operation findings count (the words an operation uses, see the interface specification, section
Words an operation uses) and queues every finding, however many arrive in one cycle. One report per cycle
leaves on the unit's ``*_ecc_*`` port to ``sur_csr_ecc``. A report is ``SUR_ER_W`` bits: the double flag, the
table id and the 16-bit address of the specification (``SUR_ER_*``). ``sur_wot``, which has twelve sources, keeps
one FIFO per source in ``sur_ecc_merge``, and the other units, with up to five, share one ``sur_ecc_q``.

``sur_ecc_q`` takes all operation findings of a cycle at once, in source order, and never refuses one. It raises
``stall`` from a register when it holds ``STALL_LEVEL`` operation findings, ``sur_evt`` ORs it into the table
stall, and the operations already launched find room because ``DEPTH`` holds ``STALL_LEVEL`` plus every finding
that ``SUR_TBL_LATE`` more operations can bring. Scrub findings never count towards that mark. The queue raises
``scrub_hold`` once ``SCRUB_LEVEL`` scrub findings wait, and every table of the unit then keeps its scrub findings
back and takes no new scrub reads, so the scrub never stalls an operation. ``DEPTH`` also holds ``SCRUB_LEVEL``
plus the scrub findings of the two cycles that the hold needs to act. Findings beyond the free entries would be
lost, and ``lost`` pulses for them, which a checker flags, so a lost count is a failure and not a silent
undercount.

A shared queue needs a write port into every entry for every source, which at twelve sources and 256 entries is a
crossbar that synthesis keeps as plain registers. ``sur_ecc_merge`` instead gives each source a FIFO of its own
(``sur_fifo`` in flops) with one write port. One report leaves per cycle, taken round robin from the FIFOs that
hold one, starting after the one served last, except that the source named by ``FIRST`` is taken first whenever it
holds one. A FIFO asks for the stall once it holds ``STALL_LEVEL`` operation findings and raises ``scrub_hold``
once it holds ``SCRUB_LEVEL`` scrub findings. Both marks are registered and count the push of the cycle but not
its pop, which keeps the arbiter off the stall path and can only hold one cycle longer.

Each FIFO is sized by the reach of its source, the number of cycles from an operation's launch to its last
finding there. When the stall shows in cycle *s*, packets whose last beat was taken in cycle *s* still launch at
*s* + 2 (``LAUNCH_LAG``), and a source brings at most one finding a cycle, so at most ``LAUNCH_LAG + 1 + REACH``
more operation findings arrive. A table shows a held scrub finding only in the cycle after one with
``scrub_hold`` low, so one scrub finding can follow the one that raised the hold. The depth is therefore
``STALL_LEVEL + LAUNCH_LAG + 1 + REACH + SCRUB_LEVEL + 1``. In ``sur_wot`` both levels are 1.

==================================  ======================================  =====  =====
Source in ``sur_wot``               Last read of an operation               Reach  Depth
==================================  ======================================  =====  =====
Index way (eight FIFOs)             key B of a replace at P1                4      10
Order record, pending word          record read of a cancel or replace, P4  7      13
EXECID                              P0                                      3      9
Free list (``FIRST``)               none, read ahead of allocation          0      6
==================================  ======================================  =====  =====

That is 121 entries of 18 bits (scrub flag, double flag, address), and the table id comes from a parameter per
source. The free list is the exception to the reach rule. It reads ahead of allocation, and a run of double-bit
entries is dropped and read again in every cycle, stall or not, so its findings are not bounded by the
operations in flight. We serve it first, so its FIFO is emptied in the cycle after each push and never holds more
than one report. The other FIFOs wait behind such a run, but the stall bounds them and the run ends with the
list. A finding that meets a full FIFO is lost and ``lost`` pulses, which the checker of ``sur_wot`` flags.

``sur_csr_ecc`` registers the six ports, counts every report in ``ECC_SINGLES`` or ``ECC_DOUBLES``, sets the
interrupt bits, captures the first one in ``ERR_INFO`` and ``ERR_ADDR``, and queues it for a notice (single) or
alarm (double) beat, which takes the stamp of the cycle it leaves in. Its 64-entry queue takes singles while it
holds 26 or fewer and doubles while it holds 58 or fewer, which leaves room for the six reports of one cycle. A
beat it cannot take is counted in ``NOTICE_DROPS``, after its report was counted. The queue sends one beat per
cycle to the notice queue of ``sur_vdt``.

Scrub
-----

``CTRL.SCRUB_EN`` reaches every unit as ``csr_scrub_en``. Every ``sur_tbl`` and ``sur_rec_ram`` walks its own
addresses from 0 upwards and round again while it is set and its unit's ``scrub_hold`` is low, and pulses
``scrub_lap`` when it takes its last address.

- ``sur_tbl`` offers the walk address to its scrub port, which takes an idle bank or a write-buffer hit and runs the
  scrub pipeline of `The banked table, sur_tbl`_. A corrected word is written back into an idle bank unless a write
  to its address was granted after the scrub read, and a double-bit word is never written back.
- ``sur_rec_ram`` reads the walk address in a cycle without an access, registers the word from the macros and
  decodes it two cycles after the read in a decoder of its own, so the operation read path gains only a flop
  load. It writes a corrected word back in the next cycle without an access unless a write to its address came
  after the scrub read. It keeps one scrub in flight and holds at most one finding, and the next scrub read waits
  until that finding has been reported and its write-back done or dropped. The report shows on ``scrub_err_*``
  one cycle after a cycle with ``scrub_hold`` low. The walk therefore takes at most one address every three
  cycles, or every four when the word has an error.
- A SYMBOL word is kept in two ``sur_rec_ram`` tables, the static part and the reference part, and ``sur_arith``
  joins their walks. Each table shows ``scrub_ready`` from registers when its walk has nothing in flight, and it
  takes a scrub read only in a cycle without an access and with ``scrub_join`` high. The static table joins on the
  reference table's ready flag and on the reference table seeing no access. The reference table joins on the static
  table's ready flag alone, since every static access is a reference access too, which keeps the access decode off
  the scrub enable of the larger table. Both parts are therefore read in one cycle, their findings show on
  ``scrub_err_*`` in the same cycle, and ``sur_arith`` ORs the two valid flags and the two double flags into one
  finding. A table shows a clear double flag and the address of its latest scrub read when it has no finding, so the
  OR needs no select. In the decode cycle each table also shows its own flags on ``scrub_part_*``, and
  ``sur_arith`` returns the flags of the whole word on ``scrub_word_*``, double when either part is double. A part
  is written back only when it is single itself and the word is single. For example, a word with a single static
  part and a double reference part keeps both parts as they are, and a clean part beside a single one is not
  rewritten. The other part's flags come from its scrub decoder and only reach the write-back register, so the
  operation read path does not see them. The map tables tie ``scrub_join`` high and feed ``scrub_part_*`` back
  into ``scrub_word_*``.
- The free list in ``sur_wot_alloc`` keeps eight check bits with each entry and walks the entries it holds, in
  cycles in which the allocator does not read or write the list.

The BUCKET table of ``sur_thr`` also walks while ``CTRL.SCRUB_EN`` is clear, with a second walk that reports
nothing, to rewrite old token buckets (see `Old buckets`_). Its scrub walk keeps its own position meanwhile.

Each unit pulses its ``*_scrub_lap`` output when every one of its tables has pulsed ``scrub_lap`` since the unit's
previous pulse, and ``sur_csr`` counts a pass in ``SCRUB_PASSES`` when all six units have pulsed since the previous
pass.

The interface specification (section Scrub) gives the rate of each kind of walk at rest and when orders and events
take every slot. As an example, an account that every order and every fill writes keeps its EXPOSURE bank busy in
every cycle, so the EXPOSURE walk waits at the next address in that bank until the traffic moves on, and no pass
ends in the meantime.

Slot table writes
-----------------

The table writes that recover a word (interface specification, section Recovery) launch as slot operations of kinds
``SUR_OP_CTL_EXP_WRITE``, ``SUR_OP_CTL_POS_WRITE``, ``SUR_OP_CTL_ORDER_RETIRE`` and ``SUR_OP_CTL_CLEAR`` (with
``ctl_table_p0`` naming INDEX, WASH, BUCKET or EXECID). The copy of ``TBL_ADDR`` and ``TBL_DATA`` that ``sur_csr``
takes at the ``TBL_CMD`` write stays until the command is done, so ``ctl_table_p0``, ``ctl_addr_p0`` and
``ctl_data_p0`` hold still from the launch to the done, and a unit takes them at whatever stage it needs without a
pipeline of its own. Each command reads at the stage at which orders read that table, sees the writes ahead of it
through the same forwarding, and writes at P11 through the table's write port, so the operations behind it see the
new word through the same forwarding as any write.

===================  =========  =================================================================================
Command              Owner      Action at P11
===================  =========  =================================================================================
EXPOSURE write       sur_exp    writes the record from ``ctl_data_p0``
POSITION write       sur_exp    writes the pair's way; else, when a candidate set reads with a double-bit error,
                                that whole set (sub-table 0 first); else the place of a new key; ``NOT_FOUND`` when
                                the pair has no way and neither set has a free way or an error
LOCATE               sur_exp    adds the delta to the locate of the pair's way, saturating; else creates the pair
                                at the place of a new key; writes nothing with ``DOUBLE`` when a candidate set
                                reads with a double-bit error, or with ``NOT_FOUND`` when neither set has room
ORDER retire         sur_wot,   sur_wot removes the index entry of the key in ``ctl_data_p0`` if it names the
                     sur_wsh    handle, writes the record ``FREE`` with the generation in ``ctl_data_p0`` plus one
                                and clears the pending word, and never gives the handle back to the allocator;
                                sur_wsh frees the handle's slot through its WASH_LOC word as a close does and
                                writes that word to zero. ``TBL_STATUS`` takes the error bits of both units.
INDEX clear          sur_wot    writes each way of the bucket that read with a double-bit error as taken, with a
                                key that hashes to the next set, so no request matches it until the close of the
                                order whose record names the way empties it
EXECID clear         sur_wot    empties the set
WASH clear           sur_wsh    empties the selected way, or every way when the tag word reads with a double-bit
                                error, the payload words of the other ways in the cycles after (see `Wash store`_)
BUCKET clear         sur_thr    writes the account's word to its reset value
===================  =========  =================================================================================

The owner answers on its ``*_ctl_done`` and ``*_ctl_status`` outputs, and ``sur_thr`` gains that port for BUCKET.

Ports added for the scrub and the table writes:

=======================================  ======  ==============================================================
Port                                     Units   Meaning
=======================================  ======  ==============================================================
``csr_scrub_en``                         all     ``CTRL.SCRUB_EN``, from a register of ``sur_csr``
``map_scrub_lap`` ... ``thr_scrub_lap``  out     every table of the unit has finished a walk since the last pulse
``ctl_table_p0``                         in      also to ``sur_wot``, ``sur_wsh`` and ``sur_thr``
``ctl_addr_p0``                          in      also to ``sur_thr``
``ctl_data_p0``                          in      also to ``sur_wot``
``thr_ctl_done``, ``thr_ctl_status``     out     ``sur_thr`` to ``sur_csr``, as for the other owners
=======================================  ======  ==============================================================

Wash matcher
------------

``sur_wsh`` owns the wash store and the WASH_LOC words, and it decides the wash reasons and the gate cancels of
every new order and replacement. It reads the launch bus like every unit and takes the following from its
neighbours. Every signal is named for the stage at which it is valid.

=========================  ===  ===========  ===================================================================
Port                       Dir  Width        Meaning
=========================  ===  ===========  ===================================================================
``op_*_p0``                in                The launch bus. An event's handle is in its token field, or in
                                             token 2 for ``SUR_OP_EV_REPL_SET``.
``ctl_addr_p0``,           in   16, 512      Address and selection of a WASH read (``SUR_OP_CTL_WASH_READ``).
``ctl_data_p0``
``map_group_p2``           in   12           Group of the account record, from a register.
``map_group_known_p2``     in   1            The account is below ``ACCOUNTS`` and its record was read without a
                                             double-bit error, so the wash key is known and its words are used.
``map_policy_p5``          in   2            Policy of that group.
``wot_token_p11``          in   32           Token of the new order or replacement committing at P11.
``wot_close_p10``          in   1            The event at P10 closes its order if it commits.
``wot_unmark_p10``         in   1            The event at P10 clears its order's cancel-pending mark if it commits.
``vdt_commit_p11``         in   1            The operation at P11 commits.
``vdt_mark_p11``           in   1            The order at P11 is rejected with a reason that sends gate cancels.
``wsh_fail_p10``,          out  1, 8         The lowest wash reason (0x2E to 0x32), or ``ECC`` for a double-bit
``wsh_reason_p10``                           error in a word the order uses, from registers.
``wsh_dbe_p10``            out  1            A double-bit error in a word the operation uses.
``wsh_cancel_p10``         out  1            Gate cancels go out if ``wsh_reason_p10`` is the final reason.
``wsh_cancel_mask_p11``    out  16           The crossing slots that get a gate cancel, valid with
                                             ``vdt_mark_p11``.
``wsh_cancel_slots_p11``   out  16 x 37      Token, session and short bit of each slot (``SUR_GC_*``), slot
                                             *i* at ``[37i +: 37]``.
``wsh_stall``              out  1            A write buffer or a WASH clear asks for a stall.
``wsh_init_done``          out  1            The init sweep of the unit's tables has ended.
``wsh_ctl_*``              out  1, 512, 4    Done, data and status ``{bad, not found, single, double}`` of a
                                             WASH read or clear, at P11. For a retire the single and double
                                             bits alone are valid, and ``sur_csr`` adds them to the status of
                                             ``sur_wot``. Both give the findings as read.
``wsh_ecc_*``              out  1, 1, 4, 16  One ECC report a cycle, table ``WASH`` or ``WASH_LOC``.
=========================  ===  ===========  ===================================================================

``sur_map`` gives the group at P2 and locks the account of an order whose ``wsh_dbe_p10`` is set, like those of
the other units. ``sur_vdt`` takes ``wsh_fail_p10`` and ``wsh_reason_p10`` into the verdict like any unit, and
registers ``vdt_mark_p11`` when the order is clean, no other unit failed it and ``wsh_cancel_p10`` is set. With
``vdt_mark_p11`` it keeps the mask and the slots in its gate-cancel queue, one entry per order, and sends one
GATE_CANCEL beat per slot from the cycle in which the order's verdict reaches c24, in the cycles that verdicts
leave free. The credit counts that queue like the egress queue, so the 16 cancels of every order in flight always
find room. ``sur_csr`` accepts WASH reads, refuses WASH writes, and takes a fifth ECC report port. The event
reconciler will drive ``wot_close_p10`` and ``wot_unmark_p10``. Until it is built they are tied low at the top.

Wash store
~~~~~~~~~~

The wash store keeps one entry per group and symbol pair with live orders, keyed by ``{group[11:0],
symbol[13:0]}``. It has two sub-tables of ``WASH_SETS`` sets and eight ways, and a key has one candidate set in
each, ``hash0`` in sub-table 0 and ``hash1`` in sub-table 1 (``sur_hash`` with a 26-bit key and W =
log2(``WASH_SETS``)). Group 9 and symbol 7 land in sets 0x5A5 and 0x8F4 at full size. The entry is split into a
tag and a payload word, in these tables.

==========  =================================  ==========  =================  ======  =====
Table       Organisation                       Depth       Word               Read    Write
==========  =================================  ==========  =================  ======  =====
Tags        16 sur_tbl, one per sub-table      4,096       entry valid, key   P2      P11
            and way (``u_tags.gen_way[i]``,                (27 + 8)
            *i* = 8 x sub-table + way)
Payload     4 sur_tbl, one per sub-table and   32,768      16 slots of one    P5      P11
            side (``gen_pay[2*sub+side]``),                side
            address ``{set, way}``                         (1,648 + 208)
WASH_LOC    sur_tbl by handle (``u_loc``)      ``ORDERS``  ``{sub-table,      P0      P11
                                                           set, way}``
                                                           (16 + 8)
==========  =================================  ==========  =================  ======  =====

The payload of an entry is 32 slots of ``SUR_WS_W`` bits, buy slots 0 to 15 and sell slots 16 to 31 in the unit's
view. It is stored in two tables per sub-table, one per side, because a single 3,296-bit word would make a write
buffer wider than the lint and the RAM tiling expect. The short bit of release 1.1 took a half from 1,632 to 1,648
bits. Its check bits stay at 26 lanes of 8, and the tiling of a bank is as before, 2 x 8 fakeram7_256x256 at the
layout size of 256 sets and 4 x 48 fakeram7_2048x39 at full size (read from the elaborated ``sur_ram_sp`` of both
versions). Both halves are read and written together, and a word counts as double when either half failed. All
tables sweep to zero after reset, the payload tables in 8,192 cycles.

The scrub walks a tag word and a payload word as one word each, with one finding and a write-back of the whole
word or of none of it (see `The banked table, sur_tbl`_). The eight tag tables of a sub-table join their walks,
so a set is taken only in a cycle in which its bank is idle in all eight. The two payload halves see the same
reads, writes and drains, and they write back together, so their walks stay in step without a join. We keep the
join off the payload tables on purpose, because their read address is the tightest path of the unit (below), and
the checker of ``sur_wsh_pay`` holds the halves to one walk. The scrub findings leave the result port of the
tables without waiting for ``scrub_hold``, so the report queue keeps room for the four scrubs that each walk can
have in flight when the hold shows.

A tag can be written without a read, because each way has its own table. An entry is created by writing its tag
and removed by writing a zero tag into that way, and the payload word is written in the same cycle.

A WASH write on a set whose tag word reads with a double-bit error empties the whole set. The eight tags are
written together at P11, but a sub-table has one payload write port, so the clear writes only the named way's
payload word at P11 and the unit then sweeps the other seven ways, one a cycle, in the cycles in which no operation
writes a payload word. The sweep uses the same write port as the commit, so the payload forwarding takes its writes
like any other. To keep events, WASH reads and retires away from the old words, ``wsh_stall`` is raised from the
clear's P0 until the sweep has ended. That is 11 cycles for a WASH write, and 19 when it empties the set with
no order behind it.

The stall is taken at ingress and at launch, so an order that was already past ingress can still launch one or two
cycles behind the clear. That order sees the emptied set through its tags and may create an entry in one of its
ways. It writes the whole payload word of that way, so the way drops out of the sweep. As an example, a clear that
names way 2 of set 0x5A5 in sub-table 0, with a double-bit error in the tag of way 5, writes all eight tags and
way 2's payload at its P11. When an order behind it creates its entry in way 0 of that set one cycle later, the
sweep writes ways 1, 3, 4, 5, 6 and 7 in the six cycles after that.

Wash pipeline
~~~~~~~~~~~~~

An operation works on one entry, which we call its place ``{sub-table, set, way}``. A new order or replacement
whose key is known (``map_group_known_p2`` and a symbol below ``SYMBOLS``) hashes ``map_group_p2`` with its symbol
at P2 and reads both candidate sets in all 16 tag tables. The tag data arrives at P5, where the eight keys of each
set are compared with the order's own, which gives the taken ways and the matching way, if any. The place of an
event is in the WASH_LOC word of its handle, read at P0 and ready at P3, and a WASH read takes its place from
``ctl_addr_p0`` and the selection. The payload word is read at P5 at the place found in that cycle and arrives at
P8.

Two table inputs are not registers or a small mux of registers. The tag read address is the hash of
``map_group_p2`` and the symbol, where each set bit is an XOR of 12 to 14 of the 26 key bits, four levels of
two-input gates. ``map_group_p2`` comes straight from the output register of the account table. The
payload read address is the place found at P5, after the key compare and the tag forwarding of that cycle. Both
feed only the buffer lookup and bank grant of ``sur_tbl``, which are registered in front of the macros, so every
macro pin is still driven by a flop. Registering either address would move the payload data to P9 and leave no
cycle for the merge before the checks.

The payload address is the tighter of the two. In the synthesis estimate of ``sur_wsh`` alone at full size, it
settles 1,332 ps after the clock edge, and the buffer lookup and bank grant behind it end 19 ps before the
required time. Logic added to the key compare or the tag forwarding at P5 comes straight off that margin.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work in ``sur_wsh``
   * - P0
     - Events read WASH_LOC by handle (token 2 for ``SUR_OP_EV_REPL_SET``).
   * - P2
     - Orders with a known key and WASH reads read the tags of both sets.
   * - P3
     - The WASH_LOC word arrives.
   * - P5
     - Key compare and payload read at the place it gives. The policy joins the fields.
   * - P8
     - The payload arrives and is merged with the writes issued since the read.
   * - P9
     - Crossing compare of the order with the 16 opposing slots, and the two results for P10.
   * - P10
     - The result is picked by ``vdt_commit_p11``. The slot to take, the way to create, the slots to mark and the
       slot that holds an event's handle are worked out on the view after the commit at P11, and registered.
   * - P11
     - Commit. The payload word, the tag and the WASH_LOC word are written, and the WASH read answers.

Forwarding
~~~~~~~~~~

Every write of the unit is issued at P11 and covers a whole word, so forwarding is a replacement and never a merge
of fields. We forward by the following keys.

- Tags, by sub-table and set. From P2 on, a tag write to a way of one of the operation's two sets replaces that
  way's taken and match bits, and before the read data arrives it marks the way as overridden so that the late
  data is ignored for it. The matching way, and so the place, follows these updates, which makes a key created
  or removed by an earlier operation visible, and keeps two keys off one way (case 5 of section Requests that
  meet).
- WASH_LOC, by handle, from P0 on. Like the tags, a write before the data arrives at P3 marks the word as
  overridden.
- Payload, by place. At P8 the read is replaced by the newest of four writes that hit the operation's current
  place: the three issued at P11 while the read was in flight (a three-entry history) and the one issued in the
  same cycle. At P9 and at P10 the registered view is replaced by the write of the cycle. A read issued to a place that
  the operation no longer has is dropped, and an operation with no place sees an empty word.

The checks at P9 and the writes worked out at P10 do not wait for that replacement. ``vdt_commit_p11`` arrives late
in the cycle, and a 3,296-bit mux in front of the price compares would put it on the longest path of the unit. We
use the fact that the operation at P11 and the operation at P9 or P10 saw the same earlier writes. When the write
hits, the register view differs from the written word only in the valid and pending bits that the write changes
and in the slot that it inserts. The compares therefore run on the register view, one more compare covers the new
slot, and the commit selects slot masks after them. The hit itself is found from registers: the place of the write
against the stage's place, the key of a creating order against the stage's key, and for an event the handle of an
inserting order against its own.

Payload hits compare places, not keys. An event knows only the place, and a place changes hands only by a
removal followed by a creation, both of which are writes that the stages see. A hit also clears the error flags of
the view, because the word the operation now uses was written, not read, so a double-bit error under a write ahead
decides nothing. The report does not follow the view. ``sur_wsh_view`` keeps the flags and the place of the read
itself beside the view down to P10 and P11, and the report and the status of a WASH command or a retire take those,
so a read counts what it found also when a write ahead replaced the word or the operation lost its place before P10.
An order whose entry an operation one to five slots ahead removes has read the old word at P5 and counts its error,
and one whose entry is created that close ahead of it reads no payload word.

At P9 the view includes every operation up to the one at P11. The operation at P10 is not yet decided, and it is
never an order when an order is at P9. It can be an event that closes a slot, removes the entry or clears a mark.
For an order at P9, ``sur_wsh`` therefore computes two reasons, one on the view and one with the effect of the
event at P10 applied as ``wot_close_p10`` and ``wot_unmark_p10`` say, including the way it frees when it removes
an entry. Both are registered with their cancel flags, and P10 picks one by ``vdt_commit_p11``, as ``sur_wot`` and
``sur_exp`` do. The writes themselves (the slot to take, the way to create, the slots to mark) are worked out at
P10 on the view after the commit at P11 and registered, so the table inputs at P11 come from registers through a
slot-wide mux.

As an example, take a resting sell at 10.00 of group 3, an event E that closes it and a buy B at 10.05 of the same
group, launched in the next cycle. At B's P9, E is at P10 with its slot found, and B registers ``WASH_CROSS`` as
the result without E and no reason as the result with E. E commits, so B takes the second, and at P10 B places its
buy in the entry that E leaves. If E was the last slot, E removes the entry and B creates it again in the set that
is then less loaded.

Marks written by an order at P11 are seen by the order two cycles behind it at P9 through the payload write (case 8
of section Requests that meet).

Slot rules
~~~~~~~~~~

A buy crosses a valid sell slot with a price at or below its own, a sell a valid buy slot at or above. A short sale
(side 3) is a sell here. It takes a sell slot with its short bit set, and the bit goes with the slot into the
gate-cancel entry and the WASH read. A market order crosses every opposing slot, and a market slot, stored with
price 0, crosses every order of the other side. An order takes the lowest free slot of its side, and a new entry
goes into the candidate set with fewer taken ways (sub-table 0 on a tie), in its lowest free way. A close frees the
slot whose token carries the closing handle and leaves the entry alone when no slot does, so a stale WASH_LOC word
is harmless. When the freed slot was the last valid slot of both sides the entry is removed. An unmark clears the
pending bit of that slot only.

ECC reports
~~~~~~~~~~~

The unit reports from the read flags of the tables, and only for the words an operation uses, at P10. A finding is
one report for each of these.

==================  ===========================================  =====================  ===================
Word                Used by                                      Table, address         Flag
==================  ===========================================  =====================  ===================
Tags of sub-table   an order with a known key (both sets), a     WASH, ``{s, set}``     any way of the set
*s*                 WASH read (its set)
Payload word        an order whose entry exists, a WASH read,    WASH, ``{s, set}``     either side half
                    an event with close or unmark                of the place read
WASH_LOC word       an event with close or unmark                WASH_LOC, handle
==================  ===========================================  =====================  ===================

An event whose WASH_LOC word has a double-bit error does not use a payload word. A tag that reads with a
double-bit error matches no key, whichever of its bits failed, so an order whose entry sits in that way finds no
entry and reads no payload word. The order is rejected with ``ECC`` for its tag word in any case. A removal by
the event at P10 writes a zero tag into its way before the order at P9 decides, so the second result of that
order leaves a double-bit error of that way out, as it does for a way that a WASH clear at P10 empties.

The findings of one operation go into the unit's ``sur_ecc_q`` in the order of the table above, with the five
scrub findings of a cycle (one per tag word, payload word and WASH_LOC walk), and one report leaves per cycle. The
queue asks for a stall at four entries and raises ``scrub_hold`` at two scrub findings. It has 128 entries, which
covers the 100 that can arrive: the four of the stall mark, four sources for each of the 16 cycles of operations
still in flight, the two of the scrub mark and six findings per scrub walk. No report is dropped.

Throttles
---------

``sur_thr`` owns the session and account token buckets, the repeat fingerprints and the kill switches. The account
bucket and fingerprint share one BUCKET word per account (``SUR_BK_*``), read at P5 and written at P11 like the
exposure and position tables. The session buckets and the refill counter are flops. Buckets whose mark grows
old are rewritten full before the counter can wrap onto it (see `Old buckets`_).

=========================  ===  ===========  ===================================================================
Port                       Dir  Width        Meaning
=========================  ===  ===========  ===================================================================
``op_*_p0``                in                The launch bus, with ``op_time_p0`` for the repeat window.
``time_ns``                in   64           Time of every cycle, registered for the refill counter.
``evt_init_done``          in   1            The init sweep has ended. The refill starts at its rising edge.
``csr_global_kill``,       in   1, 16        Kill switches.
``csr_session_kill``
``csr_thr_interval``,      in   32, 1        ``THR_INTERVAL`` and a pulse in the cycle it is written.
``csr_thr_interval_we``
``csr_thr_sess``,          in   32, 32       Bucket depths, 0 is off.
``csr_thr_acct``
``csr_repeat_ns``          in   64           ``REPEAT_NS``.
``map_account_kill_p3``    in   1            Kill flag of the account record, from a register.
``vdt_commit_p11``         in   1            The operation at P11 commits.
``vdt_reason_p11``         in   8            Final reason of the order at P11, from a register. Tokens are
                                             taken by this reason, so a token taken stays taken when a later
                                             check rejects the order.
``thr_fail_p10``,          out  1, 8         The lowest of the kill, throttle and repeat reasons, or ``ECC`` for
``thr_reason_p10``                           a double-bit error in the BUCKET word, from registers.
``thr_dbe_p10``            out  1            A double-bit error in the BUCKET word of an order.
``thr_stall``,             out  1, 1         Write-buffer stall request and end of the init sweep.
``thr_init_done``
``thr_ecc_*``              out  1, 1, 4, 16  One ECC report a cycle, table ``BUCKET``.
=========================  ===  ===========  ===================================================================

``sur_map`` decides no kill reason. It registers the kill flag of the account record at P3, and ``sur_thr`` ranks
it with the global and session switches.

The unit takes ``op_valid_p0``, ``op_kind_p0``, ``op_session_p0``, ``op_desc_p0`` and ``op_time_p0`` of the launch
bus. ``csr_thr_interval_we`` must be high in a cycle in which ``csr_thr_interval`` already shows the written value,
because the unit sets the next refill time from both in that cycle.

Refill counter
~~~~~~~~~~~~~~

The refill counter *R* and the next refill time *N* are registers, and so is ``time_q``, which holds ``time_ns`` of
the previous cycle. The ``time_ns`` port carries the full input delay of the constraints, and a 64-bit subtract and
the *N* mux behind it do not fit in what is left of the cycle, so the refill works from ``time_q`` and runs one cycle
behind the port. When ``evt_init_done`` rises, *R* is cleared and *N* is loaded with ``time_q + THR_INTERVAL``, and
a ``THR_INTERVAL`` write loads *N* the same way. In every other cycle after the sweep, *R* counts up and *N* moves on
by the interval when the interval is not 0 and bit 63 of ``time_q - N`` is clear. A cycle that loads *N* does not
refill, since ``time_q - N`` is then minus the interval. An order takes the value of *R* in its launch cycle and
carries it down the pipeline, so it sees the refill of its launch and no later one. The repeat window takes the
order's own ``op_time_p0`` and not ``time_q``.

No carry of the counter runs across more than half the word in one cycle. The interval is added to the low
halves of ``time_q`` and *N*, in quarters with the upper quarter built for either carry, and the carry of the low
half picks the high half as is or plus one. The compare takes the borrow of the low halves to pick between two
differences of the high halves. Written as plain 64-bit sums, synthesis shared one ripple chain between the load
and the step behind the strobes' mux, and the counter missed the clock in the layout-size run.

Buckets and fingerprints
~~~~~~~~~~~~~~~~~~~~~~~~

A bucket is a deficit *D* and a mark *S* of 32 bits each. The session buckets are 16 pairs of flops. The account bucket
sits in the low 64 bits of the account's BUCKET word, and the fingerprint of the account's last accepted order (the low
14 bits of the symbol, the two-bit side code, quantity, price and launch time) in the 176 bits above it. The price of a
market order is stored as 0. The side code is the low two bits of the descriptor's side byte, which is 1 to 3 for
every order that reaches the unit, so a short sale repeats only a short sale, and a long sell only a long sell. The
BUCKET table is a ``sur_tbl`` of ``ACCOUNTS`` words of 240 data and 32 check bits, and an order reads the word of its
account at P5 when the account is below ``ACCOUNTS``, and the data arrives at P8.

The 272-bit word fills seven columns of ``fakeram7_2048x39`` (273 bits) in each bank at full size, 56 macros in all,
and five columns of ``fakeram_256x64`` per bank at the layout size, 20 in all. These are the kinds that the
271-bit word had before the side code grew, and one data bit is left before a full-size bank needs an eighth column.

The unit works out ``D' = max(0, D - (R - S))`` for the order's session and account and checks ``D'`` against
``THR_SESS`` and ``THR_ACCT``. The repeat check compares the 112 key bits with the fingerprint, requires a nonzero
stored quantity and compares ``(T - t) mod 2^64`` with ``REPEAT_NS``, where *T* is the order's ``op_time_p0``. The
kill switches take ``CTRL.GLOBAL_KILL`` and the session's ``SESSION_KILL`` bit at P0, and the account's kill flag at
P3.

The checks are split over three stages. At P7 we work out the differences of every history word as it will stand at
P8, the newest entry's two words included (``D'``, the key match and the age ``T - t``), and register them, with the
refill gain of the newest entry's taken word registered a cycle earlier still. At P8 only the read word's
differences are worked out, and the forwarding hits pick among registers. The merge registers its pick. At P9 they are compared with the depths and ``REPEAT_NS``, which were registered at P8
for every check of the order, and the reason is picked by the outcome of the order two ahead. The register-write rule
of the specification leaves the sampling stage free for orders in flight. No compare follows a pick in the same cycle.
We split it this way because synthesis, given the finished checks at P8, shared one subtractor among the candidates
behind the merge's select, and the path ran from the forwarding compare through the select into four carry chains.
Synthesis also builds these subtracts as ripple chains, so the age is kept in two 32-bit halves: the low half with its
borrow, and the high half both as is and less one. At P9 the borrow picks the high half, which is compared with the
high half of ``REPEAT_NS`` and, when equal, the low halves decide. No carry crosses all 64 bits in one stage.

======  ========================  ===============================================================================
Stage   Module                    Work
======  ========================  ===============================================================================
P0      ``sur_thr``               Decode, sample *R*, the kill switches and the repeat key.
P5      ``sur_thr``               Read the BUCKET word of the account.
P7      ``sur_thr``,              Copy the order's session bucket into a register, compare the account with the
        ``sur_thr_merge``         history as it will stand at P8, and work out the differences of the history
                                  words as they stand at P8, the word written at P11 in the next cycle included.
P8      ``sur_thr_merge``         Differences of the read word, and the merge picks one.
P9      ``sur_thr_check``         Compare with the depths and ``REPEAT_NS``, then select by the outcome of the
                                  order two ahead.
P10     ``sur_thr_check``         ``thr_fail_p10``, ``thr_reason_p10`` and ``thr_dbe_p10`` from registers.
P11     ``sur_thr``               Take the tokens, update the fingerprint, write the word.
======  ========================  ===============================================================================

At P11 ``vdt_reason_p11`` decides the tokens. The session token is taken when the session bucket is on and that
reason is NONE or above ``THROTTLE_SESS``, and the account token in the same way above ``THROTTLE_ACCT``. A taken
token stores ``D = D' + 1`` and ``S = R``. The fingerprint is replaced when ``vdt_commit_p11`` is set. The BUCKET word
is written when either changes, and otherwise left alone, so that an order rejected with ``ECC`` does not rewrite a
word with a double-bit error. The write data is a two-way mux per half between registers.

Forwarding
~~~~~~~~~~

Only orders write BUCKET and the session buckets, and orders are at least two cycles apart. The table returns the
writes issued before the read cycle, so the unit keeps the last three P11 writes in a history of flops. At P8 the read
word is replaced by a write to the same account from that history or issued in this cycle, the newest winning. The
account compares for this are made at P7 against the history as it will stand at P8, so the merge selects by flags
from registers. The session bucket is read from its flops at P7, with the write of that cycle applied, and the write
at P8 is picked after its differences are known. At P9 the order two ahead is at P11, and its write is not in the
read. Its final reason is a register by then, so we compute three versions of the account checks (the merged read, the
word that order read, and the word with its new bucket or fingerprint) and two of the session check (the flops, and
the bucket that order takes). The reason is formed for each of the eight outcomes of its session take, account take
and commit, and the take flags of P11 pick one, so the compare on ``vdt_reason_p11`` sits in front of a mux only.
Whether that order uses the same session or account is compared a cycle earlier and registered. At P10 the operation
one ahead is never an order, so nothing is left to merge. A hit clears the double-bit flag of the read, because the
write replaces the whole word.

As an example, take ``THR_ACCT`` = 1 and two orders A and B of one account launched two cycles apart, with *R*
unchanged. Both read a full bucket at P5. When B is at P9, A is at P11 with a final reason of NONE and takes the token
(``D = 1``). B picks the version with A's new bucket, finds ``D' = 1``, which is not below 1, and fails
``THROTTLE_ACCT``.

Old buckets
~~~~~~~~~~~

*R* wraps after 2^32 refills, about 21.5 s at ``THR_INTERVAL`` = 5, and a mark that old would read as if no refill
had passed. Every deficit that ``sur_thr_merge`` works out is therefore 0 when bit 31 of ``R - S`` is set, so a
mark 2^31 or more refills old reads full, and the unit rewrites a bucket full before its mark can come round. A
bucket is old when its deficit is not 0 and ``R' - S`` is 3 × 2^30 or more, and it is then written with ``D = 0``
and ``S = R'``. *R'* is ``age_count_q``, a copy of ``count_q`` one cycle late. With the seventeen subtracts on
``count_q`` itself, the unit run of synthesis gave -141 ps unrepaired on the path from ``next_q`` into ``count_q``,
against -29 ps before, and with the copy it gave +17 ps.

- The 16 session buckets are checked in every cycle, and an old one is rewritten in that cycle unless
  ``session_take11`` writes it.
- The account buckets are rewritten by the walks of the BUCKET table. ``u_table`` has ``walk_en`` tied high, so
  its second walk runs whenever ``csr_scrub_en`` is low and the scrub walk takes over while it is high. In the
  decode cycle of either walk we compare the word with *R'* and ask for a rewrite that keeps the fingerprint. A
  write of the account after the walk's read drops it.

Nothing in the pipeline merges a rewrite. An order that reads the word before the rewrite lands was launched at
most a dozen refills before the check, when the mark was already far past 2^31 refills old, so it works out
``D' = 0`` from the old word, and an order that reads it after finds ``D = 0``. The history, the session
snapshot and the outcome cases stay as they were. At rest the second walk takes one account a cycle. In
``thr_old_marks_full`` its longest lap was 16,387 cycles at full size, and at 64 accounts under traffic 76
cycles, against the 4 × ``ACCOUNTS`` that the specification allows.

As an example, take ``THR_INTERVAL`` = 5 and an account that emptied its bucket and then went quiet. After
13.4 s its mark is 2^31 refills old and every order reads the bucket full. After 16.1 s it is old, and the walk
rewrites it within a lap, some 50 us at full size. Without that, its mark would come round at 21.5 s and the
next order would find the bucket empty.

ECC
~~~

The table reports every read with a nonzero syndrome on its error port, and the unit passes it on as ``thr_ecc_*``
with table ``BUCKET`` and the account as address. There is one source, so a report is never queued or dropped. A
double-bit error in the word an order reads is reported as ``ECC`` with ``thr_dbe_p10`` set, unless a later write
to the account was merged in. Then no token is taken and no write is issued, so the error stays in the word until an
order rewrites it or the gate is reset.

Event reconciler
----------------

An event is one operation in the slot pipeline, like an order, and it reads and writes the same tables at the same
stages. What differs is where its keys come from. An order brings its account, symbol and key in the descriptor,
and an execution report brings only a token. The report therefore reads its order record at launch, and the record
supplies the account and symbol from P4 on, in time for the exposure and position reads at P5.

Ingress and launch
~~~~~~~~~~~~~~~~~~

``sur_evt`` decides ``EV_GARBAGE`` on each beat as it enters the 64-entry event queue, and a packet of several beats
takes one entry, the garbage flag set. The queue head is staged, and a REPLACE_ACK or REPLACE_REJECT leaves the
stage only after its second launch. On the launch bus an event carries its beat in ``op_desc_p0[255:0]``, with one
change: bits [63:32] hold the token of the order the operation acts on and bits [95:64] the other token of a
two-operation event, so the second operation has its tokens swapped. ``op_reason_p0`` is ``EV_GARBAGE`` for
``SUR_OP_EV_BAD`` and ``NONE`` otherwise. An order carries the index sets of its two keys on ``op_sets_p0``
(``SUR_SETS_W`` bits, from ``ing_sets_c2``), which is zero for every other operation.

================  =====================  ========================
Event             Operations             Acts on
================  =====================  ========================
ACK               ``EV_ACK``             the order
FILL              ``EV_FILL``            the order
CANCEL_ACK        ``EV_CANCEL_ACK``      the order
REPLACE_ACK       ``EV_REPL_CLOSE``      the original, then
                  ``EV_REPL_SET``        the replacement
REPLACE_REJECT    ``EV_REPL_REJECT``     the replacement, then
                  ``EV_REPL_RESTORE``    the original
CANCEL_REJECT     ``EV_CANCEL_REJ``      the order
EXCH_REJECT       ``EV_EXCH_REJECT``     the order
UNSOL_CANCEL      ``EV_UNSOL_CANCEL``    the order
REF_PRICE         ``EV_REF_PRICE``       the symbol
garbage           ``EV_BAD``             nothing
================  =====================  ========================

The ORDER and pending tables have one read port. Orders read them at P4, so ``sur_evt`` does not launch an event in
the cycle four cycles after a cancel, a replace or an ORDER read. When orders arrive every other cycle, that cycle
is an order's own, so the rule costs no event slot at the target rate.

Stages
~~~~~~

==================  =====  ======================================================================================
Unit                Stage  Work for an event
==================  =====  ======================================================================================
``sur_wot``         P0     Reads the record and pending word of the token's handle, when it is below ``ORDERS``.
``sur_wot_xid``     P0     Reads the execution-ID set (execution reports of one operation and first operations).
``sur_wsh``         P0     Reads the WASH_LOC word of the handle.
``sur_arith``       P0     REF_PRICE writes the reference word of its symbol.
``sur_wot``         P3     The record arrives and joins the record view, which snoops P11 from P0 on.
``sur_wot``         P4     Presents account, symbol and side from the view. ``sur_exp`` hashes the position
                           key, ``sur_map`` takes the account for the lock word.
``sur_exp``         P5     Reads the exposure record and both position sets, as for an order.
``sur_wot``         P6     Multiplies the record price by the fill quantity or the new leaves from P6 to P8, for
                           its own record and for ``sur_exp``. ``sur_exp`` starts the credit product ``q * p`` at
                           P1.
``sur_wot``         P9     Checks the report against its view twice, as it stands and with the operation at P10
                           applied, and presents the effect of each for ``sur_exp``.
``sur_exp``         P9     Works out both versions of its new records.
all                 P10    ``vdt_commit_p11`` of the operation ahead picks one version. ``sur_vdt`` decides the
                           commit and the alarm.
all                 P11    The writes of an applied event are issued. ``sur_vdt`` queues the alarm beat.
==================  =====  ======================================================================================

The operation at P10 learns what it writes only from the commit at P11, so ``sur_wot`` keeps the view that an event
applies in two copies, one for each outcome of that commit, and picks one at the end of P9 after the checks have
run on both.

An event's view of its record is final only at P10, while its keys are taken at P4 and the price at P6. The keys and
the price of a handle change only when an order takes the handle, and such an order must have launched at most
seven cycles before the event. Its verdict then leaves after the event's beat was accepted, so no exchange can have
sent the report. When ``sur_wot`` sees a take of its handle from P4 on and the final record carries the report's
generation, it raises ``EV_UNKNOWN``, as the interface specification allows for this case (section Requests that
meet).

Ports
~~~~~

The event ports between units are listed below. A value marked "two versions" is a pair, bit 0 (or the low half) as
the view stands and bit 1 (or the high half) with the operation at P10 applied, so that a unit can pick by
``vdt_commit_p11`` one cycle later like every other result.

===========================  ========  ===========  ================================================================
Port                         From      Width        Meaning
===========================  ========  ===========  ================================================================
``wot_ev_valid_p4``          sur_wot   1            An execution report whose handle is below ``ORDERS``. The
                                                    keys below are valid.
``wot_ev_account_p4``        sur_wot   16           The record's account.
``wot_ev_symbol_p4``         sur_wot   16           The record's symbol.
``wot_ev_sell_p4``           sur_wot   1            The record's side is sell.
``wot_ev_amount_p9``         sur_wot   64           The record's price times the fill quantity (FILL) or times the
                                                    new leaves (``EV_REPL_SET``), low 64 bits.
``wot_ev_close_p9``          sur_wot   2            Two versions. The event would close the order if applied. The
                                                    checks are left out for timing, and ``sur_exp`` writes nothing
                                                    for an event that fails them.
``wot_ev_leaves_p9``         sur_wot   2 x 32       Two versions. The record's leaves before the event.
``wot_ev_reserved_p9``       sur_wot   2 x 64       Two versions. The record's reservation before the event.
``wot_fail_p10``             sur_wot   1            The event must not be applied.
``wot_reason_p10``           sur_wot   8            The event's alarm, including ``EV_OVERFILL`` (applied) and
                                                    ``ECC_DOUBLE`` for its record, pending word or EXECID set.
``wot_detail_p10``           sur_wot   32           Detail word of the alarm.
``wot_used_p10``             sur_wot   1            The record was read without a double-bit error and is live
                                                    with the token's generation, so the later words are used.
``wot_dbe_p10``              sur_wot   1            Events: a double-bit error in the EXECID set, used or not.
``wot_close_p10``            sur_wot   1            The event closes its order if it commits.
``wot_unmark_p10``           sur_wot   1            A CANCEL_REJECT with the gate flag, clearing the wash mark.
``exp_dbe_p10``              sur_exp   1            Events: a double-bit error in the exposure or position words.
``wsh_dbe_p10``              sur_wsh   1            Events: a double-bit error in WASH_LOC or the entry it names.
``vdt_alarm_valid``          sur_vdt   1            An alarm beat was raised (to ``sur_csr`` for ``IRQ_STATUS``).
``vdt_alarm_code``           sur_vdt   8            Its code.
===========================  ========  ===========  ================================================================

``sur_vdt`` commits an event when it is not garbage, ``wot_fail_p10`` is clear, and no double-bit error was found
in a used word (``wot_used_p10`` with ``exp_dbe_p10`` or ``wsh_dbe_p10``). Its alarm is ``EV_GARBAGE`` for garbage,
then ``wot_reason_p10`` when that is ``ECC_DOUBLE``, ``EV_UNKNOWN`` or ``EV_STALE``, then ``ECC_DOUBLE`` for a used
word, then ``wot_reason_p10``. An ``ECC_DOUBLE`` outcome sends no beat of its own, because the error report sends
one. ``sur_map`` locks the record's account at P11 when ``wot_used_p10`` is set and ``wot_dbe_p10``,
``exp_dbe_p10`` or ``wsh_dbe_p10`` is set.

``sur_exp`` releases, for a close, the reservation and the leaves from the position's open quantity, and lowers the
working count. For a FILL that does not close it releases the amount and lowers the open quantity by *q*. A FILL
also moves the net position by *q* and adds ``q * p`` to credit use, saturating. For ``EV_REPL_SET`` with new leaves
*L'* above 0 it releases the reservation less the amount and lowers the open quantity by the leaves less *L'*. Every
other kind leaves exposure and positions alone. The amount is used only where it is below the reservation, so its
low 64 bits suffice.

Execution-ID filter
~~~~~~~~~~~~~~~~~~~

``sur_wot_xid`` holds the execution-ID filter, one ``sur_tbl`` of ``SUR_EXECID_SETS`` words (``SUR_XID_*``), each
set four ways and the next way to replace. An execution report reads the set of ``fold`` of its execution ID at P0
(the XOR of its 11-bit chunks, formed in ``sur_wot_xid`` itself) and merges the P11 writes into its view up to P9, where it presents whether the ID is held, in two versions. The
operation at P11 inserts its ID when it commits and is a kind that inserts, which writes the ID into the next way
and moves the pointer on.

Area and timing after synthesis
-------------------------------

Synthesis builds the chip at full size, at the reduced table sizes of layout (``syn/layout_params.f``) and unit by
unit, with ASAP7 RVT cells and the fakeram macros at the slow corner. Every run meets the 3,125 ps clock on the
synthesis estimate of the layout, which counts wires, the clock tree and port buffers, with wide nets taken as
buffered. Each row below is ``make synth SYNTH_RUNS=NAME`` for its run. The unit runs time the unit's ports
against 30% of the period, except where ``syn/UNIT.sdc`` gives the budget of the register that drives the port in
the chip (``sur_thr``, ``sur_wot`` and ``sur_wsh``). ``sur_tbl`` is one table at its default size. Time is wall
time with two threads on a machine shared with other jobs, and memory is the peak that synthesis reports. The
netlist timed as written, without the buffers that layout adds, misses in some runs, and the known issues list
those paths (section Timing).

=========  =======  ==========  =========  =========  ======  ==========  ========  ===========
Run        Commit   Slack (ps)      Cells  Registers  Macros  Area (um2)  Time (s)  Memory (MB)
=========  =======  ==========  =========  =========  ======  ==========  ========  ===========
full       90df0c9        +161  3,469,860    651,514   4,697  14,173,768     2,117       11,450
layout     f2a5645        +110  3,761,649    780,880     499   1,512,979     2,795        9,970
sur_ing    f2a5645        +742     10,134      1,690       0       1,631         6          119
sur_evt    f2a5645        +178      5,080      1,112       5       1,851         2           90
sur_map    f2a5645        +140     57,168     10,426      44     119,627        41          267
sur_arith  f2a5645        +249     25,575      5,042      40     137,957        14          162
sur_wot    f2a5645         +33    451,710     86,923     600   1,170,670       225        1,264
sur_exp    f2a5645        +101    658,899    116,749     576   1,681,756       473        2,168
sur_wsh    29f39e5         +68  2,112,728    395,206   3,344  10,846,951     1,487        4,673
sur_thr    f2a5645          +4     89,622     19,769      56     201,852        54          393
sur_vdt    f2a5645        +371     35,825     10,651      32       8,327        18          198
sur_csr    f2a5645        +215     28,323      5,478       0       4,452        23          308
sur_tbl    f2a5645          +1     40,311      7,587      32     113,270        27          211
=========  =======  ==========  =========  =========  ======  ==========  ========  ===========

The reduced-size run has more registers than the full-size one, because a bank of 4,096 bits or less is built in
flops (`Tables and macros`_). At the reduced depths the sixteen wash tag tables are such banks, with 139,264
registers between them.

``sur_wot`` missed by 146 ps with the chip's 30% budget on every input, on paths from the table command into the
event checks. Its constraints give the inputs that leave registers elsewhere in the chip (the command copy of
``sur_csr``, the commit register of ``sur_vdt``, the P9 registers of ``sur_arith`` and the scrub enable) 15% of
the period, and the launch bus, which leaves the launch mux of ``sur_evt`` behind registers, 26%. The reason for
each is in ``syn/sur_wot.sdc``.

At full size the chip takes 14.17 mm2, of which the macros take 13.66 mm2 and the wash store alone 10.53 mm2.
Registers take 0.19 mm2 and the other cells 0.32 mm2. The netlist is flat, and only registers and macros keep the
name of the instance they came from, so the share of each unit below is counted by name in the netlist of the
full-size run. The other cells of a unit are known only from its own run in the table above.

============  =========  ======  ================
Unit          Registers  Macros  Macro area (um2)
============  =========  ======  ================
sur_ing           1,690       0                 0
sur_evt           1,112       5             1,147
sur_map          10,416      44           111,451
sur_arith         5,024      40           134,154
sur_wot          86,677     600         1,103,780
sur_exp         116,672     576         1,585,085
sur_wsh         395,206   3,344        10,532,831
sur_thr          18,794      56           187,816
sur_vdt          10,566      32             2,637
sur_csr           5,355       0                 0
sur_rst_sync          2       0                 0
Whole chip      651,514   4,697        13,658,901
============  =========  ======  ================

The registers fall into the groups below, counted by name in the netlist of the full-size run.

====================================  =========  =====  ==============================================================
Group                                 Registers  Share  Largest
====================================  =========  =====  ==============================================================
Write buffers of sur_tbl                411,747    63%  wash payload 239,004, POSITION 65,486, INDEX 31,800, wash tags
                                                        30,320, ORDER 14,727, BUCKET 9,543, EXPOSURE 8,903
Other logic, stage records and views     68,616    11%  sur_wsh 23,178, sur_exp 12,371, sur_wot 11,145, sur_thr 5,228
Macro pin registers                      59,105     9%  wash store 35,960, sur_exp 11,260, sur_wot 6,600
Scrub queues and stages                  58,839     9%  wash store 38,080, sur_exp 10,364, sur_wot 7,206
Table read registers                     35,950     6%  wash store 23,240, sur_exp 6,474, sur_wot 4,140
ECC report queues                        12,009     2%  sur_map 2,688, sur_wsh 2,489, sur_wot 2,048, sur_csr 1,588
FIFOs in registers                        5,248     1%  reject queue and gate-cancel fields of sur_vdt
====================================  =========  =====  ==============================================================

The write buffers are the largest item by far. Every ``sur_tbl`` has 32 entries, as the specification sets
(section Write-buffer stall): the stall mark of 17 and the 15 entries above it for the writes that can still
arrive. Each entry holds the encoded word, so the four payload tables of the wash store, with words of 1,840 bits,
hold 239,004 registers in their buffers, 37% of all registers in the chip. The buffers of the two POSITION
tables (996-bit words) add 65,486 and the eight INDEX ways of ``sur_wot`` 31,800.

We did not cut any of these, for the reasons below.

- Write buffers. Their depth is the specification's, and every table is read before P11 and written at P11, so
  every table can see the 14 late writes the depth is made for. Parking the data without its check bits would
  save 208 registers per payload entry (26,624 in all), but the encoder would then sit behind the buffer on the
  drain path to the write-data registers, and a read that hits the buffer would need its check bits made again
  before the decoder. We have not made that change.
- Scrub queues. Each table holds up to four corrected words waiting for an idle bank. For the payload tables
  that is 6,528 registers each. Fewer entries would stop the walk sooner under load.
- Macro pin registers. Every macro row has its own enable, write, address and data registers, so that each pin
  is driven by a flop with a dozen loads or fewer. Layout depends on that.
- Table read registers. The buffer-hit words of the first two read stages and the read data register of the
  third are the three-cycle read of ``sur_tbl``.
- Stage records and views. What the units carry down the pipeline and merge from the writes in flight is read at
  a later stage. Synthesis already removes a register that nothing reads, so a field carried too far costs no
  area, and the records that remain are read. The largest are the wash view of ``sur_wsh_view`` (six words of
  3,264 bits at P9 to P11 and in its write history) and the stage record of ``sur_wot_pipe`` (4,224).
- Report queues. Each unit's ECC report queue rounds its worst case up to a power of two, because its pointers
  wrap there. ``sur_thr`` needs 23 entries and has 32, so nine entries of 22 bits (198 registers) are spare.
  Exact depths would need pointers that wrap at any count, a change to the queue that its proof covers.
