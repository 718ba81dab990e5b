=================================
Surin-PTR interface specification
=================================

Surin-PTR is an inline pre-trade risk gate for equity order flow. It sits between
the order-entry session engines and the exchange-facing engines, so every order
passes through it. Each order descriptor is checked for integrity, against its
account's limits and kill switches, against the symbol's reference price, and
against the working orders of its beneficial-owner group, and it is forwarded
only when every check passes. Anything else gets exactly one reject carrying one
reason code. Drop-copy events from the exchange side keep the working-order table,
the exposures and the positions current. The gate serves 16 sessions, 16,384
accounts in 4,096 groups, 32,768 working orders and 65,536 account-symbol
positions. It takes one order every two cycles at 320 MHz and gives the verdict of
every order exactly 24 cycles after its last ingress beat.

This document specifies everything that is seen at the ports and registers. A
reference model written from it predicts every output beat, every register value
and every table read, given the input streams and the state stamps that the gate
attaches to its outputs. The numbers here are those of ``rtl/include/sur_defs.vh``
and ``rtl/include/sur_regs.vh``, and ``sw/sur_regs.h`` gives software the same
register map.

Conventions
===========

Bit 0 is the least significant bit. Byte *n* of a 256-bit beat is
``tdata[8n+7:8n]``, and multi-byte fields are little-endian. A field written
``[h:l]`` occupies bits *h* down to *l* of the beat, packet or record named in its
table. Sizes are given at full size. The top level ``sur_top`` takes the depths
below as parameters, so that layout can run a reduced configuration of the same
RTL, and every rule below that names a depth uses the parameter.

.. table:: Depth parameters

   ==============  =======  =================================
   Parameter       Default  Depth
   ==============  =======  =================================
   ``ACCOUNTS``    16,384   Accounts
   ``GROUPS``      4,096    Groups
   ``LIMITS``      4,096    Limit records
   ``SYMBOLS``     16,384   Symbols
   ``ORDERS``      32,768   Order records and handles
   ``INDEX_SETS``  8,192    Sets of each index sub-table
   ``POS_SETS``    16,384   Sets of each position sub-table
   ``WASH_SETS``   4,096    Sets of each wash-store sub-table
   ==============  =======  =================================

Cycles are counted on ``clk``. For a packet on order ingress, c0 is the cycle in
which its last beat (the one with ``tlast``) is accepted, and c\ *n* is *n* cycles
later. Prices are signed 64-bit integers in millionths of the currency unit, so
150,250,000 is 150.25. Quantities are unsigned 32-bit share counts.

Ports
=====

Every port is synchronous to the rising edge of ``clk``. The streams follow the
AXI4-Stream handshake, carry no ``tkeep`` or ``tstrb`` (every byte is valid), and
the gate never withdraws ``tvalid`` or changes the data of an output beat before
its handshake. The control port is AXI4-Lite with 32-bit data and a 16-bit byte
address.

.. table:: Ports of ``sur_top``

   ===================  ===  =====  ========  ============================================
   Signal               Dir  Width  In reset  Use
   ===================  ===  =====  ========  ============================================
   ``clk``              in   1                The clock, 320 MHz (3.125 ns).
   ``rst_n``            in   1                Asynchronous reset, active low.
   ``time_ns``          in   64     ignored   Time in ns, sampled by each operation in
                                              its launch cycle.
   ``s_ord_tvalid``     in   1      ignored   Order ingress, two-beat descriptors.
   ``s_ord_tready``     out  1      0
   ``s_ord_tdata``      in   256              Descriptor beat, byte 0 on ``tdata[7:0]``.
   ``s_ord_tlast``      in   1                Last beat of a packet.
   ``s_ord_tuser``      in   5                ``[3:0]`` session, ``[4]`` error.
   ``s_evt_tvalid``     in   1      ignored   Drop-copy and reference-price events.
   ``s_evt_tready``     out  1      0
   ``s_evt_tdata``      in   256              One event per beat.
   ``s_evt_tlast``      in   1                1 on every beat.
   ``s_evt_tuser``      in   1                Error.
   ``m_egr_tvalid``     out  1      0         Accepted orders and gate cancels.
   ``m_egr_tready``     in   1      ignored
   ``m_egr_tdata``      out  256              One message per beat.
   ``m_egr_tlast``      out  1                Always 1.
   ``m_egr_tdest``      out  4                Session of the message.
   ``m_egr_tuser``      out  32               State stamp of the operation.
   ``m_rej_tvalid``     out  1      0         Rejects, alarms and notices.
   ``m_rej_tready``     in   1      ignored
   ``m_rej_tdata``      out  128              One reject, alarm or notice per beat.
   ``m_rej_tlast``      out  1                Always 1.
   ``s_axil_awvalid``   in   1      ignored   AXI4-Lite write address.
   ``s_axil_awready``   out  1      0
   ``s_axil_awaddr``    in   16               Byte address.
   ``s_axil_wvalid``    in   1      ignored   AXI4-Lite write data.
   ``s_axil_wready``    out  1      0
   ``s_axil_wdata``     in   32
   ``s_axil_wstrb``     in   4                Must be ``4'hF``.
   ``s_axil_bvalid``    out  1      0         AXI4-Lite write response.
   ``s_axil_bready``    in   1      ignored
   ``s_axil_bresp``     out  2                ``OKAY`` or ``SLVERR``.
   ``s_axil_arvalid``   in   1      ignored   AXI4-Lite read address.
   ``s_axil_arready``   out  1      0
   ``s_axil_araddr``    in   16               Byte address.
   ``s_axil_rvalid``    out  1      0         AXI4-Lite read data.
   ``s_axil_rready``    in   1      ignored
   ``s_axil_rdata``     out  32
   ``s_axil_rresp``     out  2                ``OKAY`` or ``SLVERR``.
   ``irq``              out  1      0         Level interrupt, active high.
   ===================  ===  =====  ========  ============================================

Reset and start-up at the ports
-------------------------------

The gate has one clock domain and one reset, so a reset always resets the whole
gate. ``rst_n`` asserts asynchronously. While it is low, and for the two cycles of
the synchronizer after it rises, every ``tready`` and every ``tvalid`` that the
gate drives is low, the AXI4-Lite ready and valid outputs are low and ``irq`` is
low. Data outputs carry no meaning while their valid is low. A transfer that was
half done when reset asserted (a descriptor with one beat accepted, an AXI4-Lite
write with only its address accepted) is lost, and the masters must be reset
with the gate.

When the internal reset ends, the gate starts the init sweep described in
`Reset`_. The control port takes transfers from the second cycle after the
internal reset ends, and its registers read their reset values. The stream input
ports accept nothing until the sweep has ended: ``s_ord_tready`` and
``s_evt_tready`` stay low until ``STATUS.INIT_DONE`` reads 1. A table command
written during the sweep is held busy and executes after it. The output streams
stay idle because nothing can be launched before the sweep ends.

Order descriptor
================

Every order, cancel and replace arrives as one packet of two 256-bit beats. Bytes
0 to 31 are beat 1 and bytes 32 to 63 are beat 2. ``tuser[3:0]`` carries the session
and is taken from beat 1. ``tuser[4]`` flags an error detected upstream.

.. table:: Descriptor fields (bits of the 512-bit packet)

   =====  =========  ================  =====  ===========================================
   Bytes  Bits       Field             Kinds  Values
   =====  =========  ================  =====  ===========================================
   0      [7:0]      message type      all    1 new, 2 cancel, 3 replace
   1      [15:8]     side              N C R  1 buy, 2 sell, 3 sell short
   2      [23:16]    order type        N R    1 limit, 2 market
   3      [27:24]    lot code          N R    0 to 3, see `Lot and tick rules`_
   3      [31:28]    tick code         N R    0 to 4
   4-7    [63:32]    sequence number   all    per session, see `Sanitizer checks`_
   8-9    [79:64]    account           N C R  below ``ACCOUNTS``
   10-11  [95:80]    symbol            N C R  below ``SYMBOLS``
   12-15  [127:96]   quantity          N R    1 to 2^31-1
   16-23  [191:128]  price             N R    Signed. Limit orders above 0, market orders
                                              0.
   24-31  [255:192]  client order ID   N C R  the ID of this request (for a replace, the
                                              replacement's ID)
   32-39  [319:256]  original client   C R    the ID of the order to cancel or replace
                     order ID
   40-59  [479:320]  reserved                 ignored, but covered by the CRC
   60-63  [511:480]  CRC-32            all    CRC of bytes 0 to 59, little-endian
   =====  =========  ================  =====  ===========================================

Fields that a kind does not use (the "Kinds" column) are ignored for that kind.

The CRC is the CRC-32 of zlib and gzip (GZIP file format specification, RFC 1952,
section 8). It uses the polynomial 0x04C11DB7 in reflected form (0xEDB88320), with
input and output reflected, an initial value of 0xFFFFFFFF and a final XOR of
0xFFFFFFFF, over bytes 0 to 59 in increasing order. Its check value over the ASCII
string "123456789" is 0xCBF43926. Python's ``zlib.crc32(packet[0:60])`` gives the
value that bytes 60 to 63 must hold.

Worked example
--------------

A new limit buy on session 3 with sequence number 1, account 42, symbol 7, 300
shares at 150.25 (150,250,000), lot code 2 (100 shares), tick code 2 (0.01, that
is 10,000), client order ID 0x1001. The CRC of bytes 0 to 59 is 0x25485BDB.

.. code-block:: text

   bytes  0-15  01 01 01 22 01 00 00 00 2A 00 07 00 2C 01 00 00
   bytes 16-31  10 A2 F4 08 00 00 00 00 01 10 00 00 00 00 00 00
   bytes 32-47  00 00 00 00 00 00 00 00 00 00 00 00 00 00 00 00
   bytes 48-63  00 00 00 00 00 00 00 00 00 00 00 00 DB 5B 48 25

   beat 1 tdata[255:0] = 00000000_00001001_00000000_08F4A210_0000012C_0007002A_00000001_22010101
   beat 2 tdata[255:0] = 25485BDB_00000000_00000000_00000000_00000000_00000000_00000000_00000000
   tuser = 5'h03 on both beats, tlast = 0 then 1

Packet framing
--------------

A packet is every beat up to and including the beat with ``tlast``, and every
packet gets exactly one verdict. A packet with one beat is rejected as
``TRUNCATED``, and the beat after it starts a new packet, so a descriptor that
follows an early ``tlast`` at once is checked normally. A packet with three or
more beats is rejected as ``TOO_LONG`` once its ``tlast`` arrives, and none of its
beats is used. For both, c0 is the cycle of the ``tlast`` beat, and the reject
takes the session, the message type byte and the client order ID from beat 1.

Verdicts
========

An order whose checks all pass leaves on egress as one beat. Every other packet
leaves as one reject beat. While ``m_egr_tready`` and ``m_rej_tready`` stay high,
the verdict beat of every packet is transferred in exactly cycle c24, whatever
the traffic. Accepted orders leave on egress in launch order, which is ingress
order, so within a session egress order equals ingress order. Rejects leave on
the reject stream in launch order. The two streams have separate queues and are
not ordered against each other. When an output is held not ready, its verdicts
wait in order, and the other output keeps its timing.

Egress beat
-----------

``m_egr_tdest`` is the session, ``m_egr_tlast`` is 1 and ``m_egr_tuser`` is the
state stamp of the operation that produced the beat (see `State stamp`_). Bytes
that a message does not use are zero.

.. table:: Egress beat (256 bits)

   =========  ==============  ===========================================================
   Bits       Field           Content
   =========  ==============  ===========================================================
   [7:0]      message         1 NEW, 2 CANCEL, 3 REPLACE, 4 GATE_CANCEL
   [15:8]     side            1 buy, 2 sell, 3 sell short. From the descriptor.
                              GATE_CANCEL: the resting order's side code.
   [23:16]    order type      NEW and REPLACE: from the descriptor. Zero for CANCEL and
                              GATE_CANCEL.
   [63:32]    token           NEW: the new order's token. CANCEL: the target's token.
                              REPLACE: the replacement's token. GATE_CANCEL: the resting
                              order's token.
   [95:64]    original token  REPLACE: the original's token. Zero otherwise.
   [111:96]   account         From the descriptor. Zero for GATE_CANCEL.
   [127:112]  symbol          From the descriptor. GATE_CANCEL: the resting order's
                              symbol.
   [191:128]  price           NEW and REPLACE: the descriptor's price (0 for market
                              orders). Zero otherwise.
   [223:192]  quantity        NEW and REPLACE: the descriptor's quantity. Zero otherwise.
   [255:224]  client order    Low 32 bits of the descriptor's client order ID (the cancel
              ID              request's own ID for CANCEL, the replacement's ID for
                              REPLACE). Zero for GATE_CANCEL.
   =========  ==============  ===========================================================

A GATE_CANCEL beat goes to the resting order's session (``tdest``) and carries the
stamp of the order that caused it. `Wash matching`_ says when it may leave.

Reject, alarm and notice beat
-----------------------------

The reject stream carries three kinds of beat. A reject is the verdict of a
packet. An alarm reports an event that could not be applied or an uncorrectable
memory error. A notice reports a corrected memory error. ``m_rej_tlast`` is 1.

.. table:: Reject stream beat (128 bits)

   ========  ===============  =============================================================
   Bits      Field            Content
   ========  ===============  =============================================================
   [7:0]     kind             1 reject, 2 alarm, 3 notice.
   [15:8]    reason           Reason, alarm or notice code (see `Reason codes`_ and
                              `Alarms`_).
   [23:16]   session          Reject: the packet's session. Alarm of an event: the event's
                              session byte. Memory error: 0.
   [31:24]   message          Reject: byte 0 of the packet as received. Alarm of an event:
                              the event type byte. Memory error: 0.
   [63:32]   stamp            Reject and event alarm: the state stamp of the operation.
                              Memory error: the value of ``STAMP`` when the beat is
                              queued, which counts at least every operation launched
                              before the one that found the error.
   [127:64]  client order ID  Reject only: bytes 24 to 31 of the packet as received.
   [95:64]   token            Alarm and notice only: the token of the order the event
                              operation acts on, or 0. That is the event's token field,
                              except for the second operation of a REPLACE_ACK or
                              REPLACE_REJECT, whose alarm carries token 2.
   [127:96]  detail           Alarm and notice only: see `Alarms`_.
   ========  ===============  =============================================================

Memory-error notices and alarms carry no token (0), and their detail word names the
table and address.

Launch, timing and serial execution
===================================

Inside the gate, every packet, every event and every table command becomes an
operation in one in-order slot pipeline, and at most one operation launches per
cycle (with one exception below). A packet launches in cycle c2, whether it passed
the sanitizer or not, because a failed packet still needs its reject at c24. Two
packets that pass the sanitizer are at least two cycles apart, because each has
two beats. The cycles that no packet uses carry event operations, table commands
or nothing.

The launch rule in each cycle is this, in order of precedence.

#. A packet whose c2 is this cycle launches.
#. A table command that has waited ``SUR_CTL_STARVE`` (256) cycles since its
   ``TBL_CMD`` write launches. The gate lowers ``s_ord_tready`` early enough that
   no packet claims this cycle.
#. The oldest queued event operation launches, unless the packet or table
   command launched four cycles earlier reads an order record in this cycle (a
   cancel, a replace or an ORDER read), because events read their record at
   launch and orders four cycles after it. A pending read or write of the
   ACCOUNT, LIMIT, GROUP or SYMBOL table may launch in the same cycle when the
   event does not use that table (only a REF_PRICE uses one, SYMBOL), so limit
   updates need no slot of their own.
#. A pending table command launches, except an ORDER or INDEX write in the cycle
   after a replace launched, because the replace reads its second index bucket
   then.

An event operation launches at the earliest in the cycle after its beat is
accepted. Nothing launches before the init sweep has ended, and no event or table
command launches while a table asks for a write-buffer stall or a WASH table
write is in progress (see `Flow control`_).

The result of the gate is exactly that of executing the operations one at a time
in launch order. An order sees every table change made by every operation launched
before it, including the one launched in the previous cycle, and none made by an
operation launched after it. The gate meets this with forwarding inside its
pipeline, never by stalling, so an order stream in which every order uses the
same account and symbol runs at full rate. The reference model therefore needs no
knowledge of the pipeline. It needs only the order in which events and table
commands were interleaved with packets, and every verdict carries that as its
state stamp.

State stamp
-----------

The state stamp of an operation is ``{control[15:0], events[15:0]}``. *events*
counts the event operations launched before it, and *control* counts the table
commands launched before it, both modulo 2^16 and both zero after reset. Every
event beat counts, including garbage, and a replace ack or replace reject counts
twice because it launches as two operations. A garbage event counts once, whatever its type. A table command refused before launch (see `Table
commands`_) does not count. An operation's own launch is not included in its stamp. The
stamp appears on ``m_egr_tuser``, in bits [63:32] of every reject stream beat, and
``STAMP`` reads the stamp that the next operation would get.

The model replays the gate as follows. Before it processes a packet with stamp
(*C*, *E*), it applies the table commands up to count *C* and the event operations
up to count *E*, in their own arrival order, and none beyond. Stamps are
non-decreasing (modulo 2^16) in launch order, and the scoreboard checks the following bounds for
every packet, where c0 is the cycle of its last beat and *f* the cycle of its
first.

- Every table command whose ``BUSY`` cleared before cycle *f* is counted in *C*.
  No table command whose ``TBL_CMD`` write was accepted after the packet's verdict
  left is counted.
- Every event whose last beat was accepted before c0 is counted in *E* (both
  operations of a replace ack or replace reject), except at most the
  ``SUR_EVT_MARK`` (32) most recently accepted of them. No event whose last beat
  was accepted after c0 is counted. A garbage packet of several beats is one
  event, accepted with its last beat.

The relative order of events and table commands between two packets is not
visible. It matters only for the cases listed in `Requests that meet`_.

Checks and reason codes
=======================

Every packet gets one verdict. When several checks fail, the reason that ranks
first is reported. The rank is the numeric order of the codes, except that
``LOCATE`` (0x33) and ``LONG_SALE`` (0x34) rank directly after ``POSITION``
(0x2A) and ahead of ``INDEX_FULL`` (0x2B) and every later code:

.. code-block:: text

   0x01 ... 0x2A, 0x33, 0x34, 0x2B ... 0x32

The two codes were appended in release 1.1 so that no code changed its meaning.
Each check applies to the kinds marked N (new), C (cancel) or R (replace), and a
check that a kind skips never fails. The sanitizer checks (codes 0x01 to 0x0D)
look at the packet alone. Every later check (codes 0x10 to 0x34) is evaluated
against the state reached by every operation launched before the packet, so one
fixed priority covers both groups.

Sanitizer checks
----------------

The framing checks come first, then the ``tuser`` error, the CRC and the sequence
number, and then the field checks. ``TUSER_ERROR`` fails when ``tuser[4]`` is set
on any beat, or when the session on beat 2 differs from beat 1.

Each session expects a 32-bit sequence number, 1 after reset and writable in
``SEQ_EXPECT``. The sequence check runs only on packets that passed the framing,
``tuser`` and CRC checks. A match advances the expected value by one, wrapping at
2^32, even if a later check rejects the packet. A mismatch rejects the packet with
``SEQUENCE`` and leaves the expected value alone. ``TRUNCATED``, ``TOO_LONG``,
``TUSER_ERROR`` and ``CRC`` packets never change it.

Cancels are checked for message type and side, and skip the order type, quantity,
lot, tick and price checks.

Reason codes
------------

.. table:: Reject reason codes

   ====  ===============  =====  ==========================================================
   Code  Name             Kinds  Fails when
   ====  ===============  =====  ==========================================================
   0x00  NONE                    Accepted. Counted in ``REASON_COUNT[0]``.
   0x01  TRUNCATED        all    The packet has one beat.
   0x02  TOO_LONG         all    The packet has three or more beats.
   0x03  TUSER_ERROR      all    ``tuser[4]`` on a beat, or beat 2 has another session.
   0x04  CRC              all    Bytes 60 to 63 differ from the CRC-32 of bytes 0 to 59.
   0x05  SEQUENCE         all    Bytes 4 to 7 differ from the expected sequence number.
   0x06  MSG_TYPE         all    Byte 0 is not 1, 2 or 3.
   0x07  SIDE             N C R  Byte 1 is not 1, 2 or 3.
   0x08  ORDER_TYPE       N R    Byte 2 is not 1 or 2.
   0x09  QTY_ZERO         N R    The quantity is 0.
   0x0A  QTY_RANGE        N R    Bit 31 of the quantity is set.
   0x0B  LOT              N R    Lot code above 3, or the quantity is not a multiple of the
                                 lot.
   0x0C  TICK             N R    Tick code above 4, or a limit price above 0 that is not a
                                 multiple of the tick.
   0x0D  PRICE            N R    A limit price of 0 or below, or a market price other than
                                 0.
   0x10  ECC              N C R  A word the operation uses has a double-bit error.
   0x11  ACCOUNT_UNKNOWN  N C R  Account ``ACCOUNTS`` or above, or its record not valid.
   0x12  ACCOUNT_LOCKED   N R    The account's lock bit is set.
   0x13  KILL_GLOBAL      N R    ``CTRL.GLOBAL_KILL`` is set.
   0x14  KILL_SESSION     N R    The session's bit in ``SESSION_KILL`` is set.
   0x15  KILL_ACCOUNT     N R    The account record's kill flag is set.
   0x16  SYMBOL_UNKNOWN   N R    Symbol ``SYMBOLS`` or above, or its record not valid.
   0x17  SYMBOL_RULE      N R    The lot or tick code differs from the symbol record's.
   0x18  UNKNOWN_ORDER    C R    No live order has the key (session, original client order
                                 ID).
   0x19  ORDER_MISMATCH   C R    The target's account, side code or symbol (replace: also
                                 order type) differs.
   0x1A  ORDER_CLOSING    C R    The target is ``CANCEL_SENT``, ``REPLACE_SENT`` or an
                                 unconfirmed replacement.
   0x1B  DUPLICATE_ID     N R    A live order has the key (session, client order ID).
   0x1C  GROUP_MOVE       N R    Working count above 0 and working group not the account's
                                 group.
   0x1D  THROTTLE_SESS    N R    The session bucket is on and empty.
   0x1E  THROTTLE_ACCT    N R    The account bucket is on and empty.
   0x1F  REPEAT           N R    The account's last accepted order repeated within
                                 ``REPEAT_NS``.
   0x20  REF_MISSING      N R    The symbol has no positive reference price.
   0x21  REF_STALE        N R    The reference price is older than ``STALE_NS``.
   0x22  COLLAR           N R    A limit price outside the symbol's collar.
   0x23  QTY_LIMIT        N R    Quantity above the maximum order quantity.
   0x24  NOTIONAL_RANGE   N R    Notional 2^63 or above.
   0x25  NOTIONAL_LIMIT   N R    Notional above the maximum order notional.
   0x26  WORKING_LIMIT    N R    Working count plus one above the maximum.
   0x27  OPEN_BUY         N R    Open buy notional would exceed its maximum.
   0x28  OPEN_SELL        N R    Open sell notional would exceed its maximum.
   0x29  CREDIT           N R    Credit use plus open notional would exceed the credit
                                 limit.
   0x2A  POSITION         N R    The position, with the order filled, would exceed the
                                 maximum.
   0x2B  INDEX_FULL       N R    Both candidate index buckets of the new key are full.
   0x2C  ORDERS_FULL      N R    No handle is free.
   0x2D  POSITION_FULL    N R    No position entry and both candidate sets full.
   0x2E  WASH_SET_FULL    N R    No wash entry and both candidate sets full.
   0x2F  WASH_SIDE_FULL   N R    All 16 slots of the order's side are taken.
   0x30  WASH_PENDING     N R    The order crosses a cancel-pending resting order of its
                                 group.
   0x31  WASH_CROSS       N R    The order crosses a resting order, policy REJECT_NEW or
                                 BOTH.
   0x32  WASH_RETRY       N R    The order crosses a resting order, policy CANCEL_OLD.
   0x33  LOCATE           N R    A short sale would take the open short above the locate.
   0x34  LONG_SALE        N R    A long sale of an account under the long-sale rule would
                                 sell more than the account holds.
   ====  ===============  =====  ==========================================================

Codes 0x0E, 0x0F and 0x35 to 0x3F are unused. The codes of the alarm and notice
beats are listed in `Alarms`_ and `ECC`_. The exact rules behind the codes from
0x12 onwards are given in the sections that follow. Every sum and product in these
checks is computed with enough bits that nothing wraps.

Lot and tick rules
------------------

Lot and tick sizes come from a fixed set of codes. Each size is 2^a times 5^b, so
a multiple is recognised by *a* low zero bits and a zero residue modulo 5^b, and
no divide is needed. The residue is formed by folding the value in chunks whose
weights 2^(k·i) are reduced modulo 5^b, followed by a few compare-and-subtract
steps. For the model the rule is simply that the quantity or price is an exact
multiple of the size.

.. table:: Lot and tick codes

   ====  ================  ================  ================  =========================
   Code  Lot size          Tick size         Tick in currency  Factors 2^a, 5^b
         (shares)          (units)
   ====  ================  ================  ================  =========================
   0     1                 1                 0.000001          lot 1, tick 1
   1     10                100               0.0001            lot 2·5, tick 2^2·5^2
   2     100               10,000            0.01              lot 2^2·5^2, tick 2^4·5^4
   3     1,000             50,000            0.05              lot 2^3·5^3, tick 2^4·5^5
   4                       100,000           0.1               tick 2^5·5^5
   ====  ================  ================  ================  =========================

Only limit orders are checked against the tick. A market order must have price 0,
but its tick code must still be 4 or below. ``SYMBOL_RULE`` then compares the
descriptor's codes with the symbol record's, so an order that passes both checks
fits the symbol's lot and tick.

Price arithmetic
================

Reference price
---------------

Each symbol record holds a reference price, its valid flag and the time it was
set. A REF_PRICE event sets the price and the valid flag and stores ``time_ns`` of
its launch cycle as the reference time. A SYMBOL table write takes the valid flag
and the price from its data and stores ``time_ns`` of its own launch cycle. An order
launched at time *T* (``time_ns`` in its cycle c2) fails ``REF_MISSING`` when the
valid flag is clear or the reference price is not positive, and ``REF_STALE`` when
``(T - reference time) mod 2^64 > STALE_NS``. A reference time in the future
therefore reads as stale. ``STALE_NS`` resets to 1,000,000,000 (one second).

Collar
------

The symbol record holds a collar in basis points (16 bits). A limit order with
price *P* against reference *R* fails ``COLLAR`` when
``|P - R| * 10000 > R * collar``. Both sides are computed exactly by
cross-multiplication, with no divide. A price exactly on the edge passes. Market
orders are not collared.

Example. *R* = 150,000,000 (150.00), collar = 500 (5 %). Then
``R * collar`` = 75,000,000,000. A buy at 157.50 gives
``7,500,000 * 10000`` = 75,000,000,000 and passes. A buy at 158.00 gives
80,000,000,000 and fails. A sell at 142.50 passes and a sell at 142.49 gives
75,100,000,000 and fails.

Market bound
------------

A market order is priced at the market bound
``B = R + ((R * collar + 8191) >> 13)``. Because 1/8192 is above 1/10000 and the
sum is rounded up, *B* is never below the collar's upper edge. With the numbers of
the example above, ``B`` = 150,000,000 + 9,155,274 = 159,155,274. A market order
uses *B* for its notional and its reservation, and its record holds *B* as its
price. *B* is computed exactly, and a bound of 2^63 or above makes the notional
out of range.

Notional
--------

The notional of a limit order is the full signed 64x32 product
``quantity * price`` (96 bits). For a market order it is ``quantity * B``. The
order fails ``NOTIONAL_RANGE`` when the notional is 2^63 or above. Otherwise the
notional is used as a 64-bit value for the reservation and the limit checks. When
the range check fails, the 64-bit notional seen by the later checks saturates to
2^63, which cannot matter because ``NOTIONAL_RANGE`` takes priority over all of
them. Since the sanitizer only passes positive prices and quantities, a notional
that passes is between 1 and 2^63-1.

Example. Symbol with tick code 0, lot code 0, collar 500 and reference price
2^34 (17,179,869,184), account with a maximum order quantity of at least 2^30. A
limit buy of 2^30 shares at 2^34 passes the collar (the price equals the
reference) and the quantity limit. Its product is 2^64, so it is rejected with
``NOTIONAL_RANGE`` (0x24).

Limit checks
------------

The limit record named by the account record holds the limits, and the account
exposure record and the position record hold the running totals (layouts in
`Table data layouts`_). With *N* the order's notional and *Q* its quantity:

.. table:: Limit checks

   ==================  ==================================================================
   Reason              Fails when (exact arithmetic)
   ==================  ==================================================================
   ``QTY_LIMIT``       *Q* > max order quantity
   ``NOTIONAL_LIMIT``  *N* > max order notional
   ``WORKING_LIMIT``   working count + 1 > max working
   ``OPEN_BUY``        buy and open buy + *N* > max open buy
   ``OPEN_SELL``       sell and open sell + *N* > max open sell
   ``CREDIT``          credit use + open buy + open sell + *N* > credit limit
   ``POSITION``        buy: net + position open buy quantity + *Q* > max position. Sell:
                       -net + position open sell quantity + *Q* > max position.
   ``LOCATE``          sell short and open short + *Q* > locate
   ``LONG_SALE``       sell (side 2), the account record's long-sale flag set, and
                       net - (open sell quantity - open short) - *Q* < 0
   ==================  ==================================================================

All limits are unsigned except max position, the net position and the locate,
which are signed. The position totals are those of the (account, symbol) pair,
and a pair without a position entry counts as zero, its locate included, so a
short sale on such a pair fails ``LOCATE``. A sell short (side 3) is a sell for
``OPEN_SELL``, ``CREDIT`` and ``POSITION`` and for wash matching. A replace is
checked like a new order with its own quantity and notional, on top of the
original order's reservation, open quantities and open short, which stay in
place until the exchange answers.

Short sales
-----------

A short sale is a sell of shares that the account has borrowed or arranged to
borrow. Software gives each (account, symbol) pair a locate, the number of
located shares still available, and the gate keeps the pair's open short, the
sum of the leaves of its live short sales. Both are fields of the pair's
position entry. A short sale passes ``LOCATE`` while its quantity fits between
the open short and the locate.

The locate is signed, because fills consume it and nothing but software adds to
it. Every fill of a short sale lowers the locate by its whole fill quantity,
with no floor, so an overfill, or a fill after software lowered the locate
below the open short, leaves the locate below zero and the deficit visible. A
later ``LOCATE`` command of +50 on a locate of -50 brings it to 0, and funds no
new short sale. The locate saturates at -2^47 and 2^47-1, and nowhere else.

The marking of an order is its side code, and it never changes. A cancel or
replace must give its target's side code exactly, so a cancel with side 2 of a
short sale fails ``ORDER_MISMATCH``, and a replace cannot turn a short sale into
a long one or back. The order record, its wash slot and a gate cancel of it
carry a short bit, and every egress beat of a short sale, gate cancels included,
gives side 3.

An account whose record has the long-sale flag set may sell long (side 2) only
from shares it holds: its net position less the quantity of its live long sells
(open sell quantity less open short) must cover the order. The flag is clear
after the init sweep, and ``LONG_SALE`` then never fails. Short sales are not
subject to ``LONG_SALE``, and long sales are not subject to ``LOCATE``.

Lowering a locate below the open short leaves the working short sales alone
and rejects new short sales until closes, or software, bring the open short
back under it. Fills lower both by the same amount and so never close that gap.

Example. Locate 150 and a short sale S1 of 100 working, so the open short is
100. A fill of 100 on S1 closes it, lowers the open short to 0 and the locate
to 50. A new short sale S2 of 100 that launches in the next cycle sees the
state after the fill and fails ``LOCATE`` (0 + 100 > 50). The same holds for a
``LOCATE`` command of -100 that launches just ahead of S2.

Working orders
==============

Tokens and handles
------------------

Every accepted new order and every accepted replacement gets a handle, a 15-bit
record number, and the gate identifies the order to the exchange side by its
token ``{generation[16:0], handle[14:0]}``. The exchange-side engine echoes the
token in every event for that order, so events find their record without a
lookup, and the generation makes a token of a closed order stale.

Handles come from a free list that is a FIFO of ``ORDERS`` entries. The init sweep
fills it with the handles 0 to ``ORDERS``-1 in increasing order, and every close
appends its handle at the tail. Fresh handles are therefore allocated in
increasing order from 0, and freed handles are reused in the order they were
freed once the fresh ones run out. Only accepted new orders and replaces take a
handle. Every generation is 0 after reset, and a handle's generation is
incremented, modulo 2^17, when it is freed. ``ORDERS_FULL`` fails when all
``ORDERS`` handles are live.

Hashing and two-choice placement
--------------------------------

The working-order index, the positions and the wash store are hashed tables with
two sub-tables each. A key has one candidate set in each sub-table, both are read
together, and a new key is placed in the candidate set with fewer taken ways, in
sub-table 0 when they are equal, in its lowest-numbered free way. The key is full
when both candidate sets are full. Two-choice placement lets random keys fill
these tables to their nominal size without a full set.

For a sub-table of 2^W sets and a key *k* of *n* bits, set bit *j* (0 to W-1)
is the parity of *k* AND ``T[j+n-1:j]``, with bit 0 of ``T`` its least
significant bit. Each hash is thus a product with a Toeplitz matrix over GF(2),
and bit *j* does not depend on W, so a set at a reduced size is the low bits of
the set at full size:

- ``hash0(k)`` takes ``T0`` = ``0x3D28F89EF16DFF20153E21E78FB03D4A`` and gives
  the set in sub-table 0, and
- ``hash1(k)`` takes ``T1`` = ``0xE6E39F2BDB83ADF7E93D5A68948140F7`` and gives
  the set in sub-table 1.

``T0`` holds the hexadecimal digits 4,193 to 4,224 of the fraction of pi and ``T1``
the 32 digits after them (``SUR_HASH_T0`` and ``SUR_HASH_T1``). Each set bit depends
on about half of the key's bits, a different half in each bit and each hash, so keys
that differ in a few low bits, such as one session's consecutive client order IDs or
dense account, group and symbol numbers, spread over the sets of both sub-tables as
random keys do. The pair is also chosen so that such keys spread over the banks of
each table (design document, section Hashed tables and banks). The execution-ID filter has one table and no placement choice, and takes
``fold(k)``, the XOR of the key's W-bit chunks from bit 0 up, the last one padded
with zeros.

.. table:: Hashed tables

   =============  =========================  =====  ==  =================================
   Table          Key                        Width  W   Size
   =============  =========================  =====  ==  =================================
   Index          ``{session[3:0], client    68     13  2 x 8,192 sets x 4 ways
                  order ID[63:0]}``
   Positions      ``{symbol[13:0],           28     14  2 x 16,384 sets x 4 ways
                  account[13:0]}``
   Wash store     ``{group[11:0],            26     12  2 x 4,096 sets x 8 ways
                  symbol[13:0]}``
   Execution IDs  ``execution ID[31:0]``     32     11  2,048 sets x 4 ways, one table,
                                                        ``fold``
   =============  =========================  =====  ==  =================================

At reduced sizes W is log2 of ``INDEX_SETS``, ``POS_SETS`` or ``WASH_SETS``, so a
wash store of 256 sets has W = 8. As examples at full size, with
the sets of sub-table 0 and sub-table 1 in that order, the index key of session 5
and client order ID 0x0123456789ABCDEF has sets 0x19E8 and 0x0C92, the position
key of account 42 and symbol 7 has 0x36F6 and 0x2DE4, and the wash key of group 9
and symbol 7 has 0x5A5 and 0x8F4. At W = 8 the same wash key has 0xA5 and 0xF4.

An index entry is removed when its order closes, and the record keeps the
sub-table and way of its entry. A position entry is never removed, so the net
position outlives the orders. A wash entry is removed when its last slot is
freed. The execution-ID filter replaces the ways of a set in round-robin order,
starting at way 0 after reset.

Order states
------------

.. table:: Order states

   ================  ====  ==============================================================
   State             Code  Meaning
   ================  ====  ==============================================================
   ``FREE``          0     No order. The handle is on the free list.
   ``SENT``          1     Forwarded, not yet acknowledged. A replacement stays ``SENT``
                           with its replacement flag set until its replace ack.
   ``WORKING``       2     Acknowledged or partly filled.
   ``CANCEL_SENT``   3     A cancel request was forwarded. The order stays live until the
                           exchange confirms.
   ``REPLACE_SENT``  4     A replace was forwarded. The order keeps its reservation until
                           the exchange answers.
   ================  ====  ==============================================================

An order is live in every state but ``FREE``. The record's reservation is always
its leaves times its price.

Effects of an accepted order
----------------------------

A rejected packet changes no table, with four exceptions: a sequence match
advances the session's expected number, throttle tokens may be consumed (see
`Throttles and kill switches`_), an ``ECC`` reject locks the account, and a
``WASH_RETRY`` or ``WASH_CROSS`` reject under a cancelling policy marks slots and
queues gate cancels (see `Wash matching`_). An accepted packet has these effects.

.. table:: Effects of accepted orders

   =======  =============================================================================
   Kind     Effects
   =======  =============================================================================
   NEW      A handle *h* is taken from the free list. Record *h* becomes ``SENT`` with
            leaves = quantity, price = limit price (market: *B*), reservation = notional,
            replacement flag 0, link 0, last execution ID 0, and the descriptor's
            session, side, account, symbol, quantity and client order ID. The index maps
            (session, client order ID) to *h*. In the account exposure, open buy or open
            sell grows by the notional and the working count by one. When the count was
            0, the working group is set to the account record's group. The position entry
            of (account, symbol) is created if absent, and its open buy or open sell
            quantity grows by the quantity, and for a short sale its open short too. The
            record's short bit is set for a short sale. A wash slot is inserted and the
            account's repeat fingerprint is updated. Egress NEW.
   CANCEL   The target's state becomes ``CANCEL_SENT``. Nothing else changes. Egress
            CANCEL with the target's token.
   REPLACE  The replacement is inserted exactly like a NEW, under the replace's client
            order ID, quantity and price, with leaves equal to its full new quantity, its
            replacement flag set and its link set to the original's handle. The original
            becomes ``REPLACE_SENT``, its link is set to the replacement's handle, and it
            keeps its leaves, reservation, index entry and wash slot. The replace ack
            later sets the replacement's leaves to the exchange's figure and releases the
            difference. Egress REPLACE with both tokens.
   =======  =============================================================================

Closing an order, which only events do, releases its remaining reservation from
open buy or open sell, lowers the working count by one, lowers the position's
open quantity on its side by its leaves (and for a short sale the open short by
its leaves too), removes its index entry, frees its wash
slot if the slot still holds its handle, sets the state to ``FREE``, increments
the generation and appends the handle to the free list. The other record fields
keep their last values.

Events
======

Every event is one 256-bit beat with ``tlast`` = 1. The exchange side sends an
execution report for every change of an order (types 1 to 8), and a reference
price update for a symbol (type 9). Every execution report carries the exchange's
leaves quantity after the event and an execution ID, so that a report that does
not fit the gate's record is caught.

.. table:: Event beat (256 bits)

   =========  =====  =================  =================================================
   Bits       Bytes  Field              Use
   =========  =====  =================  =================================================
   [7:0]      0      type               1 ACK, 2 FILL, 3 CANCEL_ACK, 4 REPLACE_ACK, 5
                                        REPLACE_REJECT, 6 CANCEL_REJECT, 7 EXCH_REJECT, 8
                                        UNSOL_CANCEL, 9 REF_PRICE
   [15:8]     1      session            Session of the order, 0 to 15. Ignored by
                                        REF_PRICE.
   [31:16]    2-3    symbol, or gate    REF_PRICE: the symbol. CANCEL_REJECT: bit 16 is 1
                     flag               when the rejected cancel was a GATE_CANCEL and 0
                                        when it was the client's. Zero otherwise.
   [63:32]    4-7    token              The order's token. REPLACE_ACK: the original's
                                        token. REPLACE_REJECT: the replacement's token.
   [95:64]    8-11   token 2, or        REPLACE_ACK: the replacement's token.
                     client order ID    REPLACE_REJECT: the original's token. Other
                                        reports: low 32 bits of the order's client order
                                        ID.
   [127:96]   12-15  leaves             The exchange's leaves quantity after the event.
                                        REPLACE_ACK: the replacement's leaves.
   [191:128]  16-23  price              FILL: the fill price. REF_PRICE: the reference
                                        price.
   [223:192]  24-27  fill quantity, or  FILL: the fill quantity. REPLACE_ACK and
                     new client order   REPLACE_REJECT: low 32 bits of the replacement's
                     ID                 client order ID.
   [255:224]  28-31  execution ID       Every execution report. Never 0.
   =========  =====  =================  =================================================

Fields that a type does not use are ignored. Events are applied in the order their
beats are accepted. A REPLACE_ACK launches as two operations, the first on the
original and the second on the replacement. A REPLACE_REJECT also launches as
two, the first on the replacement and the second on the original. An order may
launch between the two operations. Every other event is one operation.

Event checks
------------

An event that fails a check changes no table. It raises an alarm on the reject
stream instead. The checks below are listed in their priority, and only the first
failing one is reported.

#. ``EV_GARBAGE`` (0x40) is decided at ingress. It fails when ``tuser[0]`` is
   set, ``tlast`` is 0, the type is not 1 to 9, the session is above 15 (types 1
   to 8), the execution ID is 0 (types 1 to 8), a FILL has a fill quantity of 0 or
   with bit 31 set or a price of 0 or below, or a REF_PRICE has a symbol of
   ``SYMBOLS`` or above or a price of 0 or below. Beats with ``tlast`` = 0 are
   gathered into one packet up to the next ``tlast`` like an order packet, and the
   packet raises one alarm. Its alarm takes the session, type and token fields of
   its first beat. A garbage event still launches and counts in the
   stamp, but reads and changes nothing.
#. ``ECC_DOUBLE`` (0x49): a word that the operation uses has a double-bit error.
#. ``EV_UNKNOWN`` (0x41): the token's handle is ``ORDERS`` or above, or its
   record is ``FREE``.
#. ``EV_STALE`` (0x42): the record is live but its generation differs from the
   token's.
#. ``EV_MISMATCH`` (0x43): the record's session differs from the event's, or
   the client order ID check fails. Most reports compare bits [95:64] with the low
   32 bits of the record's client order ID. The first REPLACE_ACK operation
   instead compares the handle of token 2 with the original's link, and the
   second REPLACE_ACK operation and the first REPLACE_REJECT operation compare
   bits [223:192] with the replacement's client order ID.
#. ``EV_LEAVES`` (0x44): the event's leaves differ from the leaves the record
   expects (next table).
#. ``EV_DUP_EXEC`` (0x45): the execution ID equals the record's last execution
   ID, or is held in the execution-ID filter. The second REPLACE_ACK operation
   checks only the record.
#. ``EV_STATE`` (0x46): the event is not allowed in the record's state (see
   `Order lifecycle`_).
#. ``EV_OVERFILL`` (0x47) is the one alarm that changes tables. A FILL with a fill
   quantity above the record's leaves closes the order and releases exactly its
   leaves, and the whole fill still counts toward the position and credit use.

The second REPLACE_REJECT operation makes none of these checks after
``EV_GARBAGE`` and raises no alarm of its own (see `Order lifecycle`_).

.. table:: Expected leaves

   ============================================  ================================
   Event                                         Event leaves must equal
   ============================================  ================================
   ACK, CANCEL_REJECT                            the record's leaves
   FILL with fill quantity *q* up to the leaves  the record's leaves minus *q*
   FILL with *q* above the leaves                not checked (``EV_OVERFILL``)
   CANCEL_ACK, UNSOL_CANCEL, EXCH_REJECT         0
   REPLACE_ACK, first operation                  not checked
   REPLACE_ACK, second operation                 at most the replacement's leaves
   REPLACE_REJECT, first operation               not checked
   ============================================  ================================

Order lifecycle
---------------

The tables give the effect of every request and event on its order in every
state. A state name is the new state, "close" closes the order as described in
`Effects of an accepted order`_, "same" means that the state does not change, and
a code in capitals is the reject or alarm raised, with no change. The column
"SENT R" is a ``SENT`` replacement not yet confirmed by its replace ack.

.. table:: Requests on their target

   ===============  =============  ============  =============  ============  =============  =============
   Request          FREE           SENT          SENT R         WORKING       CANCEL_SENT    REPLACE_SENT
   ===============  =============  ============  =============  ============  =============  =============
   CANCEL           UNKNOWN_ORDER  CANCEL_SENT   ORDER_CLOSING  CANCEL_SENT   ORDER_CLOSING  ORDER_CLOSING
   REPLACE          UNKNOWN_ORDER  REPLACE_SENT  ORDER_CLOSING  REPLACE_SENT  ORDER_CLOSING  ORDER_CLOSING
   ===============  =============  ============  =============  ============  =============  =============

.. table:: Events on their order

   ===================  ==========  ========  ==========  ========  ===========  ============
   Event                FREE        SENT      SENT R      WORKING   CANCEL_SENT  REPLACE_SENT
   ===================  ==========  ========  ==========  ========  ===========  ============
   ACK                  EV_UNKNOWN  WORKING   EV_STATE    EV_STATE  same         same
   FILL, *q* < leaves   EV_UNKNOWN  WORKING   EV_STATE    same      same         same
   FILL, *q* = leaves   EV_UNKNOWN  close     EV_STATE    close     close        close
   FILL, *q* > leaves   EV_UNKNOWN  close     EV_STATE    close     close        close
   CANCEL_ACK           EV_UNKNOWN  close     EV_STATE    close     close        close
   UNSOL_CANCEL         EV_UNKNOWN  close     EV_STATE    close     close        close
   EXCH_REJECT          EV_UNKNOWN  close     EV_STATE    close     close        close
   CANCEL_REJECT        EV_UNKNOWN  same      same        same      see below    same
   REPLACE_ACK op 1     EV_UNKNOWN  EV_STATE  EV_STATE    EV_STATE  EV_STATE     close
   REPLACE_ACK op 2     EV_UNKNOWN  EV_STATE  WORKING     EV_STATE  EV_STATE     EV_STATE
   REPLACE_REJECT op 1  EV_UNKNOWN  EV_STATE  close       EV_STATE  EV_STATE     EV_STATE
   ===================  ==========  ========  ==========  ========  ===========  ============

Operation 1 of a REPLACE_ACK acts on the original and operation 2 on the
replacement. Operation 1 of a REPLACE_REJECT acts on the replacement and
operation 2 on the original. A FILL above the leaves
also raises ``EV_OVERFILL``. ``EV_STALE`` takes the place of ``EV_UNKNOWN`` when
the record is live under another generation.

The effects behind the table are these.

- A FILL of *q* at price *p* lowers the leaves by *q*, releases ``q * record price``
  from the reservation and from open buy or open sell, and lowers the position's
  open quantity on the order's side by *q*. It adds *q* to the net position for a
  buy and subtracts it for a sell, and adds ``q * p`` to credit use, saturating at
  2^64-1. Leaves that reach zero close the order. A FILL of a short sale also
  lowers the open short by the part of *q* that the leaves cover (all of *q*, or
  the leaves for an overfill) and the locate by the whole *q*.
- The second REPLACE_ACK operation sets the replacement's leaves from *L* to the
  event's leaves *L'*, releases ``(L - L') * price`` from the reservation and
  from open buy or open sell, lowers the position's open quantity (and for a
  short sale the open short) by ``L - L'``, clears the replacement flag and sets the state to ``WORKING``. When *L'* is 0
  it closes the replacement.
- The first REPLACE_REJECT operation closes the replacement. The second sets the
  original (token 2) to ``WORKING`` only when the first was applied, the original
  is still ``REPLACE_SENT`` with the generation of token 2, and its link is the
  replacement's handle. Otherwise it changes nothing, and it never raises an
  alarm. The generation is needed because the first operation frees the
  replacement's handle, so a newer order on the original's handle can already
  have sent a replace that took it.
- A CANCEL_REJECT answers exactly one of the two cancels an order can have in
  flight, and its gate flag says which. With the flag set it clears the
  cancel-pending mark of the order's wash slot, if the slot is marked, and changes
  nothing else. That is how a rejected gate cancel is undone. With the flag clear
  it answers the client's cancel: a ``CANCEL_SENT`` order goes back to
  ``WORKING`` and the wash mark is left alone. Without the flag, a rejected gate
  cancel could end the client's ``CANCEL_SENT`` or a rejected client cancel could
  clear the mark of a gate cancel still in flight.
- REF_PRICE sets the symbol's reference price, sets its valid flag and stores
  ``time_ns`` of its launch cycle as the reference time, whatever the symbol
  record's own valid flag is.
- Every applied execution report stores its execution ID as the record's last
  execution ID and inserts it into the execution-ID filter. The second
  REPLACE_ACK operation stores it in the replacement's record only, the second
  REPLACE_REJECT operation stores it nowhere, and a CANCEL_REJECT with the gate
  flag inserts it into the filter only, because it changes nothing in the
  order.

An example of a fill that meets a replace. A buy of 100 at 10.00 is working and
reserves 1,000,000,000 (100 times 10,000,000). The client replaces it with 100 at
10.05, so the replacement reserves 1,005,000,000 as well. The exchange fills 40 of
the original before it takes the replace, and the FILL arrives in the slot just
after the replace. It lowers the original's leaves to 60 and releases 400,000,000.
The exchange then acks the replace with the replacement's leaves at 60. The first
operation closes the original and releases its remaining 600,000,000. The second
sets the replacement's leaves from 100 to 60 and releases 40 times 10,050,000. The
account is left with 603,000,000 reserved, which is 60 times 10.05.

Alarms
------

An alarm beat has kind 2. Its session, message, stamp and token fields come from
the event (see `Reject, alarm and notice beat`_). Alarms and notices go to the
notice queue, which holds ``SUR_NOTICE_QUEUE`` (64) beats and shares the reject
stream with the verdicts. Verdicts go first. When the notice queue is full, a new
alarm or notice is dropped, ``NOTICE_DROPS`` counts it and
``IRQ_STATUS.NOTICE_DROP`` is set. A dropped alarm still sets its interrupt bit.

.. table:: Alarm and notice codes

   ====  ===========  ======  ===========================================================
   Code  Name         Kind    Detail word (bits [127:96])
   ====  ===========  ======  ===========================================================
   0x40  EV_GARBAGE   alarm   0
   0x41  EV_UNKNOWN   alarm   0
   0x42  EV_STALE     alarm   The current token of the handle.
   0x43  EV_MISMATCH  alarm   Low 32 bits of the record's client order ID.
   0x44  EV_LEAVES    alarm   The record's leaves before the event.
   0x45  EV_DUP_EXEC  alarm   The execution ID.
   0x46  EV_STATE     alarm   The record's state in bits [2:0] and its replacement flag
                              in bit 3.
   0x47  EV_OVERFILL  alarm   The record's leaves before the fill.
   0x48  ECC_SINGLE   notice  ``{12'b0, table[3:0], address[15:0]}``
   0x49  ECC_DOUBLE   alarm   ``{12'b0, table[3:0], address[15:0]}``
   ====  ===========  ======  ===========================================================

Wash matching
=============

The gate keeps, for every group and symbol, the prices of the group's live orders,
and it never forwards an order that would cross a live order of its own group on
the opposite side. The wash store has 2 x ``WASH_SETS`` sets x 8 ways, placed by
two-choice hashing. At full size that is 2 x 4,096 sets (32,768 group and symbol
pairs with slack). Each entry has 16 slots per side, and each slot holds a live
order's token, session, price, a market flag, a cancel-pending mark and a short
bit. A short sale takes a slot on the sell side. The group is the account
record's group at launch.

Every live order keeps the place of its slot (sub-table, set and way of its entry)
in a WASH_LOC word at its handle, written when the order takes the slot. A close
reads that word to find the slot, so events need neither the group nor the entry's
key.

.. table:: Wash slot (103 bits)

   ========  ===========  ============================================================
   Bits      Field        Content
   ========  ===========  ============================================================
   [0]       valid        The slot holds a live order.
   [1]       pending      A gate cancel was sent for the order.
   [2]       market       The order is a market order.
   [6:3]     session      The order's session.
   [38:7]    token        The order's token.
   [101:39]  price        The descriptor's limit price, 0 for a market order.
   [102]     short        The order is a short sale.
   ========  ===========  ============================================================

Every accepted new order and every accepted replacement takes a slot on its side
of the entry of (group, symbol), creating the entry when absent. A closed order
frees its slot if the slot still holds its handle, and an entry with no slot left
is removed. The matcher compares the order's price with all 16 opposing slots
against the state left by every earlier operation. A buy at *P* crosses a resting
sell at or below *P*, and a sell at *P* crosses a resting buy at or above *P*. A
market order crosses every opposing slot, and a resting market order crosses every
new opposing order. Orders of every account of the group count, including the
order's own account.

The group record's policy decides what a cross does.

.. table:: Wash policies (group record bits [1:0])

   =====  ==========  ===================================================================
   Value  Policy      Effect of a cross with no cancel-pending slot
   =====  ==========  ===================================================================
   0      REJECT_NEW  Reject with ``WASH_CROSS``. No cancels.
   1      CANCEL_OLD  Reject with ``WASH_RETRY``. Every crossing resting order is marked
                      cancel-pending and gets one gate cancel.
   2      BOTH        Reject with ``WASH_CROSS``. Cancels as for CANCEL_OLD.
   3                  Behaves as REJECT_NEW.
   =====  ==========  ===================================================================

A crossing order is rejected under every policy, so the gate never forwards an
order while a crossing order of its group rests. When any crossing slot is
already marked cancel-pending, the order is rejected with ``WASH_PENDING`` under
every policy, and no cancel is sent, not even for the crossing slots that are not
marked. Cancels are sent only when the order's final reason is ``WASH_RETRY``, or
``WASH_CROSS`` under BOTH. An order rejected for any reason that ranks ahead of
these sends none, ``LOCATE`` and ``LONG_SALE`` included, so a short sale that
fails ``LOCATE`` and would cross a resting buy under CANCEL_OLD is rejected with
``LOCATE``, marks no slot and cancels nothing. ``WASH_SET_FULL`` and ``WASH_SIDE_FULL`` are decided for the slot the order
would take, and cancel-pending slots count as taken.

The retry rule of CANCEL_OLD works as follows. The client gets ``WASH_RETRY``
and may send the order again. While the cancels are pending, a resent order that
crosses them is rejected with ``WASH_PENDING``. Once the exchange acks a gate
cancel, the resting order closes and frees its slot, and a resent order is
checked against what remains. When the exchange rejects a gate cancel, its
CANCEL_REJECT clears the mark, so the resting order crosses again, and a resent
order gets ``WASH_RETRY`` and a fresh gate cancel. A gate cancel does not change
the resting order's state, so a client cancel of the same order is still accepted.
One of the two cancels then meets a closed order at the exchange, and its answer
raises ``EV_UNKNOWN`` or ``EV_STALE``.

A gate cancel becomes eligible for egress at c24 of the order that caused it. On
egress, verdict beats always go first and gate cancels use the cycles that
verdicts leave free, in the launch order of the orders that caused them. The
cancels caused by one order leave in any order. A gate cancel therefore never
leaves before the NEW or REPLACE of the order it cancels, which was accepted
earlier. Because a crossing order is never forwarded, no forwarded order crosses,
at its launch, a live order of its group that the gate knows of. At the exchange a
forwarded order may still find gate cancels of earlier orders not yet delivered,
because verdicts of later orders overtake them. Those cancels concern orders that
the forwarded order does not cross.

Throttles and kill switches
===========================

Token buckets
-------------

Each session has a token bucket of depth ``THR_SESS`` and each account one of depth
``THR_ACCT``. A depth of 0 turns that kind of bucket off. Every bucket gains one
token per ``THR_INTERVAL`` nanoseconds of ``time_ns`` up to its depth.

The refill is counted by one refill counter *R* (32 bits) shared by all buckets.
It sees ``time_ns`` one cycle late: in every cycle the refill uses *P*, the value
``time_ns`` had in the previous cycle. At the end of the init sweep *R* is 0, and
then and at every write of ``THR_INTERVAL`` the next refill time *N* is set to
``P + THR_INTERVAL`` of that cycle. In every cycle in which ``THR_INTERVAL`` is
not 0 and ``(P - N) mod 2^64`` is below 2^63, *R* grows by one (wrapping) and *N*
by ``THR_INTERVAL``. A refill therefore happens one cycle after the cycle whose
``time_ns`` allows it. At most one refill happens per cycle, so with an interval
above 4 ns and a clock that follows real time *R* counts whole intervals exactly.
The cycle in which *N* is set, at the end of the sweep or by a write, does not
refill. ``THR_INTERVAL`` = 0 stops the refill. Only the refill is late: the launch
time of an operation is still ``time_ns`` of its own launch cycle.

Each bucket stores a deficit *D* and a refill mark *S*, both zero after reset, so
every bucket starts full. An operation launched when the counter reads *R* finds
the mark ``a = (R - S) mod 2^32`` refills old and sees the deficit *D'* below.
It has a token when ``D'`` is below the depth. Taking a token stores
``D = D' + 1`` and ``S = R``.

.. table:: Deficit seen by an operation

   ========================  ======================================================
   Age *a* of the mark       Deficit ``D'``
   ========================  ======================================================
   0 to 2^31 - 1             ``max(0, D - a)``
   2^31 to 2^32 - 1          0, a full bucket
   ========================  ======================================================

Because *R* wraps after 2^32 refills, a mark left alone would come round to an
age of 0 again. The gate prevents that by rewriting every old bucket as full
long before its mark wraps, so a bucket idle for any time reads full. A bucket
with ``D = 0`` reads full at every age and is left as it is. The check of a
bucket takes the value *R'* that *R* had in the cycle before. A bucket is old
when *D* is not 0 and ``(R' - S) mod 2^32`` is 3 × 2^30 or more, and it is
rewritten with ``D = 0`` and ``S = R'``. An operation that reads it then or
later was launched at most a few refills earlier, when the mark was already far
past 2^31 refills old, so it sees a full bucket whether the rewrite has landed
or not, and a rewrite never changes what an operation sees. With
``THR_INTERVAL`` = 5 a mark becomes old after 16.1 s, and it would wrap after
21.5 s.

The session buckets are checked in every cycle, and an old one is rewritten in
that cycle unless an order takes a token from it in the same cycle. The account
buckets are rewritten by a walk of the BUCKET table from account 0 up to
``ACCOUNTS`` - 1 and round again, which runs whether ``CTRL.SCRUB_EN`` is set or
not.

- While ``SCRUB_EN`` is set, the scrub walk of BUCKET (see `Scrub`_) rewrites
  every old bucket that it reads. Its reports stay as that section gives them,
  and a rewrite takes an idle bank ahead of the next scrub read, as a scrub
  write-back does.
- While ``SCRUB_EN`` is clear, a second walk with a position of its own reads
  the BUCKET words through the same idle banks and reports nothing. Each walk
  keeps its position while the other runs, so the scrub resumes where it was
  stopped.
- A rewrite keeps the repeat fingerprint and is written through an idle bank, as
  a scrub write-back is. It is dropped when an operation writes the account
  after the walk read it, because that write stores a new mark or a full bucket.
  A walk that finds the account in the write buffer leaves it to its next round.
- A word with a double-bit error is never rewritten, and its orders fail
  ``ECC`` until a BUCKET write resets it (see `Recovery`_). With ``SCRUB_EN`` clear, a
  word with a single-bit error is rewritten with the same error in place, so the
  next read of it finds and reports the error as before. With ``SCRUB_EN`` set,
  it is corrected and reported like every scrub finding.

Like the scrub, the walk uses only banks and cycles that no operation uses, so
it never holds an order. At rest it takes one account a cycle, or one in four
cycles at the least while it rewrites, so it visits every account bucket within
4 × ``ACCOUNTS`` cycles: 65,536 cycles at full size and 4,096 cycles at
``ACCOUNTS`` = 1,024. Under load it waits, as the scrub does, for a cycle in
which the bank of its address is idle. A bucket stays old for at least 2^30
refills before its mark could wrap, which is 2^30 cycles (3.4 s) at the fastest
refill of one a cycle and 5.4 s at ``THR_INTERVAL`` = 5. Only a bank kept busy in
every cycle for that long, by orders in every slot on accounts of that bank,
could hold the walk past it.

A new order or replace takes a session token when its session bucket is on and no
reason of lower code than ``THROTTLE_SESS`` applies. If the bucket has no token,
the order fails ``THROTTLE_SESS``. It takes an account token when the account
bucket is on and no reason of lower code than ``THROTTLE_ACCT`` applies, and fails
``THROTTLE_ACCT`` when there is none. A token taken stays taken even when a later
check rejects the order. Cancels take no token and are never throttled.

Repeated orders
---------------

Every account keeps the fingerprint of its last accepted new order or
replacement: symbol, side code, quantity, price as in the descriptor (0 for
market orders) and the launch time *t*. An order launched at *T* fails ``REPEAT``
when its symbol, side code, quantity and price equal the fingerprint and
``(T - t) mod 2^64 < REPEAT_NS``. ``REPEAT_NS`` = 0, its reset value, turns the
check off. The fingerprint is zero after reset and cannot match, because its
quantity is 0.

Kill switches
-------------

``CTRL.GLOBAL_KILL`` rejects every new order and replace with ``KILL_GLOBAL``,
``SESSION_KILL`` bit *s* those of session *s* with ``KILL_SESSION``, and the kill
flag of an account record those of the account with ``KILL_ACCOUNT``. Cancels pass
all three, so a killed account can still pull its orders, and no kill switch
cancels working orders by itself.

ECC
===

Every table word carries SECDED check bits, one Hsiao (72,64) code per 64-bit
lane. The testbench injects errors through its memory models, and the gate must
correct every single-bit error and detect every double-bit error. A word counts as
single when one or more lanes were corrected and none failed, and as double when
any lane failed.

.. table:: Table identifiers and ECC addresses

   ==  ========  =================================================================
   Id  Table     Address reported
   ==  ========  =================================================================
   0   ACCOUNT   account
   1   LIMIT     limit record index
   2   GROUP     group
   3   SYMBOL    symbol
   4   LOCK      account >> 6 (64 accounts per word, account bit ``account & 63``)
   5   EXPOSURE  account
   6   POSITION  sub-table in bit 15, set in bits [13:0]
   7   ORDER     handle
   8   INDEX     sub-table in bit 15, set in bits [12:0]
   9   FREE      free-list entry
   10  WASH      sub-table in bit 15, set in bits [11:0]
   11  BUCKET    account (account token bucket and repeat fingerprint)
   12  EXECID    set
   13  WASH_LOC  handle
   ==  ========  =================================================================

Words an operation uses
-----------------------

An error counts only in a word that the operation uses. A word is used when the
key that names it is known: the account is below ``ACCOUNTS``, the symbol below
``SYMBOLS``, the account record was read without a double-bit error (for the words
it names), the index found the target (for the target's record), and an event's
record is live with a matching generation (for the words after it).

.. table:: Words used per operation

   ================  ====================================================================
   Operation         Words
   ================  ====================================================================
   NEW               ACCOUNT, LOCK word, LIMIT and GROUP named by the account record,
                     SYMBOL, both INDEX buckets of the new key, EXPOSURE, both POSITION
                     sets, BUCKET, both WASH sets (every way's key) and the WASH entry of
                     the order's group and symbol when it exists
   REPLACE           As NEW, plus both INDEX buckets of the original key and the target's
                     ORDER record
   CANCEL            ACCOUNT, both INDEX buckets of the original key, the target's ORDER
                     record
   Failed packet     none
   Execution report  The ORDER record of its token, then EXPOSURE of the record's
                     account, both POSITION sets of the record's account and symbol, the
                     EXECID set (not for the second operation of a REPLACE_ACK or
                     REPLACE_REJECT), and for a report that closes its order or
                     clears a wash mark, the WASH_LOC word of the handle and the WASH
                     entry it names (see the table of wash words per report below).
                     The second REPLACE_REJECT operation uses only the original's
                     ORDER record.
   REF_PRICE         none. The reference fields of the SYMBOL word are written without
                     being read.
   Garbage event     none
   Table command     the addressed word (LOCK: its word, POSITION and LOCATE: both
                     POSITION sets of the pair, INDEX:
                     the four ways of the bucket, WASH: the set's tag word and the
                     named way's payload word). BUCKET and EXECID writes use none,
                     and an ORDER write uses the two INDEX buckets of the key it
                     names and, as a close does, the handle's WASH_LOC word and the
                     WASH entry it names, but not the record, which it overwrites.
   ================  ====================================================================

A word is counted when an operation reads it, also when a write of an operation
ahead replaces it before the decision (see the design's forwarding). The finding
is then counted and reported as usual, but a double-bit error in it decides
nothing, because the operation decides on the value that was written.

INDEX ways are the exception. A double-bit error in an INDEX way that an
operation reads decides as usual, also when a write of an operation ahead has
replaced that way before the decision. The gate follows the index writes ahead
of an operation by key and by bucket, not way by way, so it cannot prove that the
bad way is one that was rewritten, and it rejects what it cannot prove safe. As
an example, an order rests in way 0 of an INDEX bucket, and way 0 takes a
double-bit error. A CANCEL_ACK closes the order, which rewrites way 0, and a
cancel of another order whose key has a candidate set in that bucket launches
three cycles after the CANCEL_ACK. The cancel reads way 0 before the write lands,
so it is rejected with ``ECC``, its account is locked and an ``ECC_DOUBLE``
alarm names the bucket. A cancel that launches once the write has landed reads
the rewritten way and is checked as usual.

An order finds the WASH entry of its group and symbol through the tags of its
two candidate sets. The eight tags of a set are one word for counting, so each
set gives at most one finding. A tag that reads with a double-bit error matches
no key, whichever of its bits failed. When that tag is the one of the way that
holds the entry, the order does not find the entry, reads no payload word and
counts no error of it. It is rejected with ``ECC`` all the same, because its tag
word is double. Events, retires and WASH commands name their way and read the
payload word there whatever its tag holds. The table below gives the rule for a
double-bit error in the tag of the way that holds an entry.

.. table:: Double-bit error in the tag of an entry's way

   ============  ========================  =======================  ========================
   Operation     Words read and counted    Payload word read        Decision
   ============  ========================  =======================  ========================
   NEW, REPLACE  The tag words of both     None. The entry is not   Rejected with ``ECC``.
                 candidate sets of the     found, and the errors
                 entry's group and symbol  of its payload word are
                                           not counted.
   Other order   The tag words of both     The order's own entry,   Rejected with ``ECC``.
                 sets of a NEW or REPLACE  when a tag that reads
                 of another key, one of    without a double-bit
                 them the bad tag's set    error matches its key
   Close,        The handle's WASH_LOC     The word that WASH_LOC   Applied as usual. A
   mark clear    word and the payload      names                    close that frees the
                 word it names, no tag                              last slot writes a zero
                                                                    tag, which replaces the
                                                                    bad one.
   ORDER write   As a close                As a close               As a close. The record
                                                                    and the WASH_LOC word
                                                                    are written as usual.
   WASH read     The tag word of the       The named way's word     Both are returned as
                 named set and the named                            stored, with
                 way's payload word                                 ``TBL_STATUS.DOUBLE``.
   WASH write    As a WASH read            The named way's word     Every way of the set is
                                                                    emptied, with
                                                                    ``TBL_STATUS.DOUBLE``.
   ============  ========================  =======================  ========================

A tag that a write of an operation ahead replaces before the order decides is
counted as read and decides nothing, as for any other word. As an example, the
entry of group 9 and symbol 7 is in way 2 of set 0x5A5 of sub-table 0, and that
tag holds a double-bit error. A close of the entry's last slot launches, and a
buy of group 9 and symbol 7 launches one cycle later. The buy reads the bad tag
and reports a double-bit error for the tag word of set 0x5A5 of sub-table 0.
When the close commits, it writes a zero tag into way 2 before the buy decides,
so the buy finds no entry and, if no other tag of its two sets reads with a
double-bit error, it is checked as usual and creates the entry again when it is
accepted. When the close does not commit, the buy is rejected with ``ECC``.

The payload word of a wash entry is read early, and the writes of the six operations
launched just ahead of the reader have not landed when it reads. The reader is a NEW
or REPLACE whose entry exists, an execution report that closes its order or clears
its mark, a WASH command or an ORDER write. The place it reads is the one it has
after every operation launched six or more slots ahead: for an order, the way whose
tag holds its key, for an event or an ORDER write, the place in its WASH_LOC word,
and for a WASH command, the named way. The word it reads is the one left by the
operations launched seven or more slots ahead. The table below gives the rule for an
error in that word, by the distance *d* in slots from the launch of the writer to
the launch of the reader.

.. table:: Error in a payload word that a write ahead replaces

   ==========  ===================================  ===============  ===================
   *d*         Word read                            Error counted    Double-bit error
   ==========  ===================================  ===============  ===================
   1 to 5      The old word at the reader's place.  Yes, at the      Decides nothing.
               An entry that the writer creates is  place read.
               not yet seen, so no word of it is
               read. An entry that the writer
               removes is still read.
   6           The old word at the reader's place.  Yes, at the      Decides nothing.
               An entry that the writer creates is  place read.
               read, and one that it removes is
               not.
   7 or more   The word as written.                 No error is      Not found.
                                                    found.
   ==========  ===================================  ===============  ===================

The error counted is the one in the word that the read returned, with the table
and address of the place read, also when the reader has lost that place or
moved to another one before its decision. The reader decides on its entry as
every operation ahead of it left it, which is serial execution: an order whose
entry was removed ahead finds no entry, and one whose entry was created ahead
sees the word the creator wrote. A double-bit error that the read found decides
only when no write of an operation ahead replaced the word.

As an example, a sell of group 9 and symbol 7 rests alone in the entry in way 2 of
set 0x5A5 of sub-table 0, and the payload word of that way holds a single-bit error
(a double-bit error would stop the close below). A CANCEL_ACK closes the sell,
counts the error and removes the entry, and a buy of group 9 and symbol 7 launches
three slots after it. The buy reads the old word, so ``ECC_SINGLES`` grows by one
more and a second ``ECC_SINGLE`` notice names WASH address 0x05A5. The buy then
finds no entry, is checked as usual and creates the entry again when it is accepted.
A buy launched six slots after the CANCEL_ACK already sees the entry removed and
reads no payload word, and one launched seven or more slots after it counts nothing
either.

A WASH command, and an ORDER write for its WASH_LOC and payload words, give in
``TBL_STATUS`` every finding that they count in those words, each word on its own,
also in a word that a write ahead replaced after the read: ``SINGLE`` for a
single-bit finding and ``DOUBLE`` for a double-bit one. A double-bit error in such a
word decides nothing, so a WASH read returns the word as written, a WASH write
empties the named way only, unless the tag word of the set still reads with a
double-bit error after the writes ahead, and an ORDER write frees the handle's slot
as usual. Software therefore finds every finding of its command in ``TBL_STATUS``,
in the counters and in ``ERR_INFO`` alike.

An execution report whose handle is below ``ORDERS`` reads the words after its
record whether the record is live or not, and it counts and reports their errors in
either case. Those words decide ``ECC_DOUBLE`` only when they are used. The account
and symbol that name them are those of the record, which a ``FREE`` record keeps
from its last order. The WASH_LOC word and the payload word are the exception. An
execution report reads the WASH_LOC word of its handle, and the payload word at the
place that word names, only when it closes its order or clears its mark. It does so
when its ORDER record, and its EXECID set when it uses one, read without a
double-bit error and it passes the checks from ``EV_UNKNOWN`` to ``EV_STATE``. A
double-bit error in its EXPOSURE or POSITION words does not change this. Such a
report counts both words, the payload word only when the WASH_LOC word reads without
a double-bit error, and every other report reads and counts neither.

.. table:: Wash words read and counted per execution report

   ===============================  ================================================
   Report                           WASH_LOC word and payload word
   ===============================  ================================================
   FILL of the leaves or more,      Both, when the report passes its checks
   CANCEL_ACK, UNSOL_CANCEL,
   EXCH_REJECT
   REPLACE_ACK                      Both for the first operation. For the second,
                                    both when its leaves are 0.
   REPLACE_REJECT                   Both for the first operation, none for the
                                    second.
   CANCEL_REJECT of a gate cancel   Both, when the report passes its checks
   ACK, FILL below the leaves,      None
   CANCEL_REJECT of a client
   cancel
   Report that fails one of those   None
   checks
   ===============================  ================================================

A report on a closed handle fails ``EV_UNKNOWN`` (or ``EV_STALE`` once the
handle serves a newer order), so it reads neither the handle's WASH_LOC word,
which still names the place of the closed order, nor the payload word there. An
error in that word is counted when an operation that uses it reads it, or when
the scrub does.

The free list holds each freed handle with eight check bits. It is read ahead of
allocation, so no order uses it, and a finding counts when the entry is read
ahead, with the entry's place in the list (0 to ``ORDERS``-1) as the address. A
single-bit error is corrected and the handle is allocated as usual. A double-bit
error drops that entry's handle, which is not allocated again until the next
reset, and raises an ``ECC_DOUBLE`` alarm. No order is affected, and
``ORDERS_FULL`` comes one handle earlier.

Effect of an error
------------------

A single-bit error is corrected, and the operation proceeds as if the word were
good. An operation does not rewrite a word only because it found one, but the
scrub writes the corrected word back, unless an operation wrote the same address
after the scrub read. A table command that corrects an error sets
``TBL_STATUS.SINGLE``. A double-bit error has the outcomes below, and apart from
every finding, a table command's included, raises an ``ECC_DOUBLE`` alarm.

.. table:: Double-bit errors

   ====================  ==================================================================
   Found by              Outcome
   ====================  ==================================================================
   New, cancel, replace  The order is rejected with ``ECC``, and at its commit the
                         descriptor's account, if below ``ACCOUNTS``, is locked.
   Event                 The event is not applied. The account of its order is locked if
                         the order record itself was read without a double-bit error. The
                         ``ECC_DOUBLE`` alarm of the error report is the event's alarm,
                         and the event raises no second one.
   Table command         ``TBL_STATUS.DOUBLE`` is set and read data is returned as stored.
                         Nothing is locked. A write acts as `Recovery`_ says.
   Scrub                 The word is never written back and nothing is locked.
   ====================  ==================================================================

Every single-bit error increments ``ECC_SINGLES``, sets ``IRQ_STATUS.ECC_SINGLE``
and is captured in ``ERR_INFO`` and ``ERR_ADDR`` if no error is held there. A
double-bit error does the same with ``ECC_DOUBLES`` and ``IRQ_STATUS.ECC_DOUBLE``.
Orders, events, table commands and scrub also raise an ``ECC_SINGLE`` notice for a
single-bit error.
The detail word of both reports names the table and address (see `Alarms`_). An
error is counted each time a word is read with it.

Locks
-----

Each account has a lock bit, 64 accounts to a LOCK word. A lock is set by an
``ECC`` reject or a double-bit error on an event, and is cleared only by a LOCK
table write. A locked account's new orders and replaces fail ``ACCOUNT_LOCKED``,
and its cancels pass.

A double-bit error in a LOCK word makes every account of the word read as locked.
A new order or replace that uses such a word is rejected with ``ECC``, and at its
commit the word is rewritten with all 64 bits set. A LOCK write to a word with a
double-bit error rewrites it with every bit set except the bit being cleared, and
reports ``TBL_STATUS.DOUBLE``. A LOCK read of such a word returns 1 (locked). No
software write can therefore unlock an account that software did not clear
itself.

Recovery
--------

A double-bit error stays in its word until the word is written. Until then every
order that uses the word is rejected with ``ECC``, and every event that uses it
raises ``ECC_DOUBLE`` and is not applied, but no other word is affected, so the
rest of the gate trades on. Clearing the lock of the account does not let it
trade while the word is bad. Software restores or retires each kind of word with a
table write (see `Table commands`_), after which the next order on the account is
checked as usual.

.. table:: Table writes that recover a word

   ==========  =====================================================================
   Table       Write
   ==========  =====================================================================
   ACCOUNT,    Writes the record.
   LIMIT,
   GROUP,
   SYMBOL
   LOCK        See `Locks`_.
   EXPOSURE    Writes the record from ``TBL_DATA``. Software gives the open buy and
               sell, the credit use, the working count and the working group.
   POSITION    Writes the pair's entry where it is found. When it is not found and
               a candidate set reads with a double-bit error, that set (sub-table 0
               first) is rewritten with the pair in way 0 and the other ways empty,
               and software writes the other pairs of that set again.
   ORDER       Retires the handle (below).
   INDEX       Makes each way of the bucket that reads with a double-bit error hold
               an entry that no request matches. The way stays taken until the
               order that held it closes, which empties it as usual, or until
               reset, and a way that held no order stays taken until reset.
   WASH        Empties the named way. When the set's tag word reads with a
               double-bit error, every way of the set is emptied.
   BUCKET      Writes the account's word to its reset value: a full bucket and a
               zero repeat fingerprint.
   EXECID      Empties the set and sets its round-robin pointer to way 0.
   LOCATE      Never recovers a word. It writes nothing when the pair is not
               found beside a candidate set that reads with a double-bit error.
   ==========  =====================================================================

An ORDER write retires the handle in ``TBL_ADDR``, whatever its record holds.
``TBL_DATA`` gives, in the ORDER layout, the session and client order ID of the
order that software last knew on the handle. The write removes the INDEX entry of
that session and client order ID if it names the handle, writes the record
``FREE`` with the generation in ``TBL_DATA`` plus one and every other field zero,
clears the handle's pending marks, and frees the handle's wash slot as a close
does when its WASH_LOC word reads without a double-bit error. The WASH_LOC word is
then written to zero. The handle is not allocated again until the next reset, unless
no order held it: a handle that is free when it is retired (in the free list, or
never handed out yet) keeps its place there and is handed out as usual, with the
generation it had there, and the order that takes it writes its record anew.
The exposure, working count and position that the order held are left as they
are, and software corrects them with EXPOSURE and POSITION writes. An event for a
retired handle finds a ``FREE`` record (``EV_UNKNOWN`` or ``EV_STALE``), and a
cancel or replace of its client order ID fails ``UNKNOWN_ORDER``.

An INDEX way that an INDEX write rewrites, or an emptied WASH way, loses what it
held: the orders in such an INDEX way can no longer be cancelled or replaced
through the gate (their events still apply), and the slots of an emptied WASH
way no longer take part in wash matching. Software retires or cancels those
orders as it sees fit.

Scrub
-----

With ``CTRL.SCRUB_EN`` set, every table walks its own addresses from 0 upwards
and starts again at 0 after its last one, all tables at once, and reads only
through banks and cycles that no operation uses. The free list walks the entries
it holds. Scrub reads see every write issued before them, including those still
in a write buffer. Clearing ``SCRUB_EN`` stops each walk where it is, and setting
it again resumes it there. A pass ends when every table has walked all of its
addresses since the previous pass ended, and ``SCRUB_PASSES`` counts passes. Scrub
does not launch in the slot pipeline and does not count in the stamp. The
BUCKET walk also rewrites old token buckets (see `Token buckets`_), and a
second walk of BUCKET does that while ``SCRUB_EN`` is clear.

How fast a walk goes depends on the kind of table and on the traffic, as the
table below gives. A banked table (LOCK, EXPOSURE, POSITION, INDEX, ORDER with
its pending word, EXECID, BUCKET, WASH and WASH_LOC) has four banks and serves
one read and one write per cycle, so its walk takes an address in any cycle in
which that address's bank has no read, write or write-buffer drain, or in which
the address itself waits in the write buffer. A record table (ACCOUNT, LIMIT,
GROUP and SYMBOL) has one port, and its walk reads one word in a cycle that no
operation uses and then decodes it for two cycles. The free list walks the
tokens it holds, one every two cycles at most, in cycles in which it neither
writes a freed token into its memory nor reads one ahead for the allocator. The
rates under load assume an order every two cycles and an event in every other
slot, with every operation using every table that its kind can use.

.. table:: Scrub rate

   ==============  ===================  ================================================
   Table kind      At rest              Orders and events in every slot
   ==============  ===================  ================================================
   Banked          One address a cycle  One address in each cycle in which its bank is
                                        idle. A key that the operations write in every
                                        slot keeps its bank busy in every cycle, and
                                        the walk then stops at the next address in
                                        that bank for as long as that traffic lasts.
   Record          One word in three    One word in four cycles, since only orders use
                   cycles               these tables and they leave the event slots
                                        idle. The exception is SYMBOL when every event
                                        is a REF_PRICE of a symbol below ``SYMBOLS``.
                                        SYMBOL is then used in every cycle, and its
                                        walk makes no progress.
   Free list       One token in two     None while every cycle writes a freed token
                   cycles               into its memory or reads one ahead. A walk of
                                        an empty free list ends at once.
   ==============  ===================  ================================================

At rest a pass at full size takes about 49,200 cycles, three for each of the
16,384 words of ACCOUNT and SYMBOL, or two cycles for each stored token when the
free list holds more than 24,576 of them, up to 65,536 cycles. Under full load a
pass takes at least 65,536 cycles, and no pass ends while any walk is stopped.
A walk that has stopped goes on where it stood once a cycle or bank is left
idle.

A word that is stored in parts, such as the eight tags of a WASH set or the two
halves of a WASH payload word, is scrubbed as one word. Its parts are read in one
cycle and give one finding, with the table and address that an operation reports.
A scrub read with a single-bit error writes the corrected word back through an
idle bank, unless an operation wrote the same address after the scrub read, and
no part of a double-bit word is ever written back. Its finding is counted, captured and
reported like any other, and it locks nothing. The scrub never holds an order or
an event: a scrub finding enters its unit's report queue (see `Reports`_) only
when the queue stays below its mark with it, and the walk of that table waits
until then.

Reports
-------

Each unit collects the findings of its words, however many arrive in one cycle,
and sends one report per cycle to the counters. Every finding is counted in
``ECC_SINGLES`` or ``ECC_DOUBLES`` and none is lost. When a unit's reports fill
past its mark, order ingress and the launch of events and
table commands stop until it drains (see `Order ingress`_), as for a write-buffer
stall; the operations already launched still find room. Only the notice or alarm
beat of a finding can be dropped, at a full notice queue, and ``NOTICE_DROPS``
counts it.

Flow control
============

Order ingress
-------------

``s_ord_tready`` is high only when all of these hold:

- the init sweep has ended,
- the event backlog is below ``SUR_EVT_MARK`` (32 beats),
- no table asks for a write-buffer stall, and no unit's ECC report queue is past
  its mark (see `Reports`_),
- no table command is starving (waiting ``SUR_CTL_STARVE`` cycles),
- no WASH table write is in progress, which takes about 11 cycles from its launch,
  or 19 when the write empties the whole set (see `Recovery`_),
- the egress, reject and gate-cancel queues have room for every order in flight
  plus one (output credits), and
- the sanitizer can take a beat.

``tready`` may drop between the two beats of a packet, and c0 is still the cycle
in which the last beat is accepted. With both outputs ready and no event or
table-command traffic, ``s_ord_tready`` never drops in a stream of back-to-back
two-beat packets, whatever the accounts, symbols and keys, as long as the orders
send no gate cancels. With events in every other slot, a run of 100,000 orders is
taken without a stall while egress is ready. Gate cancels leave only in egress
cycles that verdicts leave free, one per cycle, so a stream in which most orders
send cancels is held by the gate-cancel credit (see `Output credits`_). As an
example, orders that each send 16 cancels are admitted about one every 16 cycles.

Output credits
--------------

Each order in flight holds one egress entry, one reject entry and 16 gate-cancel
entries from the moment it is admitted until its verdict leaves. Ingress is ready
only when every queue can take all of them for the orders in flight plus one, so no
verdict and no gate cancel ever finds its queue full, and no pipeline stage waits
on an output. A verdict waits only in its own queue, behind earlier verdicts.

Event queue
-----------

The event queue holds ``SUR_EVT_QUEUE`` (64) beats. The backlog counts beats
accepted and not yet launched, and a REPLACE_ACK counts until its second operation
launches. ``s_evt_tready`` is high while the sweep has ended and the queue has
room, so events are never dropped, and a full queue backpressures the drop-copy
stream. When the backlog reaches ``SUR_EVT_MARK`` (32), order ingress stops until
it drains below.

Write-buffer stall
------------------

Each table that is read at one stage and written at a later one is built from four
single-port banks. The bank of a word is the XOR of the 2-bit chunks of its word
address. When a write falls in the bank that is being read in the same cycle, it
is parked in a coalescing write buffer of ``SUR_TBL_BUF`` (32) entries, which
drains into idle banks. Reads are merged with the buffer, and repeated writes of
one address share one entry, so the same account and symbol on every order never
grows the buffer. When the occupancy of any buffer reaches ``SUR_TBL_BUF -
SUR_TBL_LATE - 1`` (17) entries, the table asks for a stall. The stall is taken only
at order ingress (``s_ord_tready`` low) and at event and table-command launch, never
inside the pipeline, so the verdict of every admitted order still leaves at c24.
The 15 entries above the mark hold the 14 writes that can still arrive and the one
issued in the cycle the stall is raised.

A stream of operations with distinct keys chosen so that all their words fall in
one bank can force this stall. Every such operation needs a read and a write in
the same bank, so one bank sustains at most one operation every two cycles, and
the stall holds the stream to that rate. Operations spread over the four banks are
never held. The floor, 0.4998 operations per cycle for a bank-aligned stream of
distinct keys with a read and a write in every operation, is measured by the table
unit test (``make test TESTS=tbl_aligned``).

Deadlock freedom
----------------

Gate-generated cancels cannot deadlock against a stalled egress, because no wait
in the gate closes a cycle.

#. Events never wait on egress. They produce no egress beats, and their alarms go
   to the notice queue, which drops rather than waits when it is full.
#. Every gate cancel, like every verdict, is produced by an order that reserved
   its queue entries before its last beat was accepted. An admitted order
   therefore always completes into its reserved entries, however long egress
   stalls.
#. A stalled egress stops only order ingress, through the credits. Events keep
   launching, their cancel acks close the resting orders, and table commands keep
   launching.
#. A write-buffer stall stops launches, which leaves the banks idle, so the
   buffer drains and the stall ends without any output moving.

Egress waits only for ``m_egr_tready``, and nothing in the gate waits for egress
except new orders at ingress, so the gate cannot deadlock.

Requests that meet
==================

Where two requests meet on one address or resource, the outcome follows from
serial execution in launch order unless the table says that it is free. A free
case is one that the stamp does not resolve, and the testbench either avoids it or
accepts every listed outcome.

.. table:: Meeting requests

   ===  ==================================  ==============================================
   No.  Case                                Outcome
   ===  ==================================  ==============================================
   1    Orders and events on one account,   Serial in launch order. Every reservation,
        symbol or position in consecutive   release and position change is exact, with no
        cycles                              stall.
   2    Fill and replace of one order in    Serial. A fill before the replace lowers the
        adjacent slots                      leaves the replace sees, and one that closes
                                            the order makes the replace fail
                                            ``UNKNOWN_ORDER``. A fill after it applies to
                                            the ``REPLACE_SENT`` original.
   3    Cancel or replace launched right    The target is found.
        after the new order it targets
   4    Two new orders with one (session,   The second fails ``DUPLICATE_ID``, however
        client order ID)                    close.
   5    Different keys in one index         Ways are claimed in launch order, no two keys
        bucket, position set or wash set    take one way, and the full cases follow the
                                            serial count.
   6    An order launched between the two   It sees the original closed and the
        operations of a replace ack         replacement not yet set.
   7    Two events with one execution ID    The second raises ``EV_DUP_EXEC``, even in the
                                            next cycle.
   8    Two crossing orders of one group    The second sees the first one's slot and
        in consecutive slots                pending marks.
   9    Gate cancel and client cancel of    Both are forwarded, and the second answer
        one resting order                   raises an alarm (see `Wash matching`_).
   10   Table command and order on one      Serial. An order with the command in its stamp
        record (limit update, account       sees the whole new record, any other the whole
        move, lock clear, symbol change)    old one, within the bounds of `State stamp`_.
   11   Limit lowered below the current     Orders launched after the write are checked
        exposure while orders are in        against the new limit. No working order is
        flight                              touched.
   12   Account moved to another group      Its new orders and replaces fail
        while it has working orders         ``GROUP_MOVE`` until its working count is
                                            zero. Its cancels pass.
   13   ACCOUNT, LIMIT, GROUP or SYMBOL     The event uses none of these tables, so they
        command in the cycle of an event    do not interact.
   14   SYMBOL write and REF_PRICE of one   Free. The later one sets the reference, and
        symbol between two packets          reading the symbol resolves it.
   15   EXPOSURE, POSITION or ORDER read    The state after every operation launched
        while events flow                   before the read. Free within the stamp bounds.
   16   Reference time against              The reference time lies between ``time_ns``
        ``STALE_NS``                        one cycle after the event beat (or ``TBL_CMD``
                                            write) was accepted and ``time_ns`` at c2 of
                                            the first order that counts it. Free when
                                            these straddle the limit.
   17   Register write (``CTRL``,           A packet whose first beat is accepted after
        ``SESSION_KILL``, ``STALE_NS``,     the write response sees the new value, and one
        ``REPEAT_NS``, ``THR_*``) and a     whose verdict left before the write address
        packet                              was accepted sees the old. Free in between.
                                            Each half of a 64-bit register acts on its own
                                            write.
   18   ``SEQ_EXPECT`` write and a packet   As above. When the packet's match and the
        of that session                     write fall in one cycle, the written value
                                            wins.
   19   AXI4-Lite read and write of one     The read returns the old value.
        register in one cycle
   20   ``IRQ_STATUS`` clear and a new      The bit stays set.
        cause in one cycle
   21   Counter clear and increment in one  The counter reads 1.
        cycle
   22   ``ERR_INFO`` clear and a new error  The new error is captured.
        in one cycle
   23   ``TBL_CMD`` written while busy      ``SLVERR``, and the command is ignored.
   24   Scrub and an operation on one       Scrub reads see every earlier write, and a
        address                             scrub write-back is dropped when an operation
                                            wrote the address after the scrub read.
   25   Execution report accepted before    Free. The report is applied as serial
        c24 of the packet that created the  execution gives, or it raises ``EV_UNKNOWN``
        order it names                      and changes nothing. No exchange can name a
                                            token before the gate has sent it, so only a
                                            corrupt drop copy meets this case.
   26   ``TBL_ADDR`` written while a        ``OKAY`` at once. The busy command keeps the
        command is busy                     address it captured.
   27   ``TBL_DATA`` written while a read   ``SLVERR``, and the write is ignored.
        command is busy
   28   ``TBL_DATA`` written while a write  ``OKAY`` at once. The busy command keeps the
        command is busy                     record it captured.
   29   ``LOCATE`` command and orders on    Serial. An order with the command in its stamp
        its pair                            sees the new locate, any other the old one.
   30   Fill of a short sale and a new      Serial. The new short sale sees the open short
        short sale of the pair in the next  and the locate that the fill left (see `Short
        slot                                sales`_).
   31   ``LOCATE`` command and a fill of    Serial. Both change the locate, and the order
        the pair in adjacent slots          of the two decides only what an order between
                                            them sees.
   32   ``LOCATE`` command on a pair that   Serial. When the order launched first, the
        has no entry and an order that      command adds to the entry that the order
        creates it, in adjacent slots       created, and when the command launched first,
                                            the order finds the entry that it created.
                                            Either way the pair has one entry.
   33   Locate lowered below the open       The working short sales are not touched. New
        short while short sales are in      short sales launched after the command fail
        flight                              ``LOCATE`` until the open short is back under
                                            the locate.
   34   Replace of a short sale and a fill  Serial, as case 2. The replacement is checked
        of the original in adjacent slots   against the open short and locate that the
                                            fill left or that it will meet, and the
                                            original's open short stays until the replace
                                            ack or reject.
   ===  ==================================  ==============================================


Registers
=========

The control port answers single-beat AXI4-Lite transfers, one read and one write
at a time, and never holds the bus for a table command or for traffic. While
``bready`` is high, the write response is valid at most ``SUR_AXIL_WAIT`` (16)
cycles after the later of the address and data handshakes. While ``rready`` is
high, the read data is valid at most ``SUR_AXIL_WAIT`` cycles after the address
handshake, a read of ``REASON_COUNT`` included. This holds from the first cycle
after the internal reset ends, during the init sweep and while a table command is
busy. Address bits [1:0] are
ignored, every response is ``OKAY`` except where noted, and a write with
``wstrb`` other than ``4'hF`` is ignored with ``OKAY``. Offsets that are not listed
answer ``SLVERR``, read as 0 and ignore writes. Bits that a register does not
define read as 0, and writes to read-only registers are ignored. The offsets and
bits are those of ``sur_regs.vh``, and ``sw/sur_regs.h`` gives software the same
values.

.. table:: Register map

   ======  ===============  ======  ==========  ===========================================
   Offset  Name             Access  Reset       Content
   ======  ===============  ======  ==========  ===========================================
   0x0000  ID               RO      0x53505452  ASCII "SPTR".
   0x0004  VERSION          RO      0x00010100  Version 1.1.
   0x0008  CTRL             RW      0           Control bits.
   0x000C  STATUS           RO      0           Status bits.
   0x0010  SESSION_KILL     RW      0           Bit *s* kills session *s*, bits [15:0].
   0x0014  IRQ_STATUS       W1C     0           Interrupt causes.
   0x0018  IRQ_ENABLE       RW      0           Interrupt enables, same bits.
   0x0020  STALE_NS_LO      RW      0x3B9ACA00  Reference age limit in ns, bits [31:0].
   0x0024  STALE_NS_HI      RW      0           Reference age limit, bits [63:32].
   0x0028  REPEAT_NS_LO     RW      0           Repeated-order window in ns, bits [31:0].
   0x002C  REPEAT_NS_HI     RW      0           Repeated-order window, bits [63:32].
   0x0030  THR_INTERVAL     RW      0           Token refill interval in ns. 0 stops the
                                                refill.
   0x0034  THR_SESS         RW      0           Session bucket depth in tokens. 0 is off.
   0x0038  THR_ACCT         RW      0           Account bucket depth in tokens. 0 is off.
   0x0040  ERR_INFO         RO, WC  0           First error capture. A write also clears
                                                ``ERR_ADDR``.
   0x0044  ERR_ADDR         RO      0           Bits [15:0] the address of the captured
                                                error.
   0x0048  ECC_SINGLES      RO, WC  0           Single-bit errors.
   0x004C  ECC_DOUBLES      RO, WC  0           Double-bit errors.
   0x0050  NOTICE_DROPS     RO, WC  0           Alarms and notices dropped at a full notice
                                                queue.
   0x0054  SCRUB_PASSES     RO, WC  0           Scrub passes ended (see `Scrub`_).
   0x0060  STAMP            RO      0           Bits [31:16] table commands and bits [15:0]
                                                event operations launched so far, each
                                                modulo 2^16.
   0x0080  SEQ_EXPECT[s]    RW      1           Expected sequence number of session *s*, at
                                                0x0080 + 4s.
   0x0100  TBL_CMD          RW      0           Table command. Writing it starts the
                                                command. Reads return the last command.
   0x0104  TBL_ADDR         RW      0           Bits [15:0] table address.
   0x0108  TBL_STATUS       RO      0           Table command status.
   0x0140  TBL_DATA[w]      RW      0           Record bits [32w+31:32w], at 0x0140 + 4w,
                                                *w* = 0 to 15.
   0x0400  REASON_COUNT[r]  RO, WC  0           Order verdicts with reason *r* (0 counts
                                                accepted orders), or alarms and notices
                                                with code *r*, at 0x0400 + 4r, *r* = 0
                                                to 255.
   ======  ===============  ======  ==========  ===========================================

.. table:: Register fields

   ==========  =====  ===========  ========================================================
   Register    Bits   Field        Meaning
   ==========  =====  ===========  ========================================================
   CTRL        [0]    GLOBAL_KILL  Rejects every new order and replace with
                                   ``KILL_GLOBAL``.
   CTRL        [1]    SCRUB_EN     Runs the background scrub.
   STATUS      [0]    INIT_DONE    The init sweep has ended.
   STATUS      [1]    TBL_BUSY     A table command is pending (same as
                                   ``TBL_STATUS.BUSY``).
   IRQ_STATUS  [0]    ECC_DOUBLE   A double-bit error was found.
   IRQ_STATUS  [1]    ALARM        An alarm with a code from 0x40 to 0x47 was raised.
   IRQ_STATUS  [2]    ECC_SINGLE   A single-bit error was corrected.
   IRQ_STATUS  [3]    NOTICE_DROP  An alarm or notice was dropped.
   ERR_INFO    [0]    VALID        An error is captured.
   ERR_INFO    [1]    DOUBLE       The captured error is a double-bit error.
   ERR_INFO    [7:4]  TABLE        Table id of the captured error.
   TBL_CMD     [3:0]  TABLE        Table id.
   TBL_CMD     [8]    WRITE        1 for a write, 0 for a read.
   TBL_STATUS  [0]    BUSY         The command has not finished.
   TBL_STATUS  [1]    DOUBLE       The command found a double-bit error.
   TBL_STATUS  [2]    SINGLE       The command corrected a single-bit error.
   TBL_STATUS  [3]    NOT_FOUND    A POSITION read found no entry, or a POSITION write
                                   or LOCATE found neither the pair nor room for it.
   TBL_STATUS  [4]    BAD_CMD      The command was refused.
   ==========  =====  ===========  ========================================================

RO is read only, RW read and write, W1C cleared by writing 1, and WC cleared by any
write. ``ECC_SINGLES``, ``ECC_DOUBLES``, ``NOTICE_DROPS``, ``SCRUB_PASSES`` and
``REASON_COUNT`` are 32-bit counters that saturate at 2^32-1. ``REASON_COUNT[r]``
for a reason code counts one verdict per packet, and no gate cancel. For an event
alarm code (0x40 to 0x47) it counts the alarms raised with that code, a dropped
alarm included. ``REASON_COUNT[0x48]`` and ``REASON_COUNT[0x49]`` are the counters
``ECC_SINGLES`` and ``ECC_DOUBLES`` under a second address: they read the same value,
and a write to either address clears it. The other codes read 0. ``ERR_INFO``
keeps the first error, single or double, until it is cleared.

Table commands
--------------

Software reads and writes the tables through ``TBL_CMD``, ``TBL_ADDR`` and
``TBL_DATA``.

#. Write the record into ``TBL_DATA`` (for a write, or the symbol for a POSITION
   read) and the address into ``TBL_ADDR``.
#. Write ``TBL_CMD`` with the table id and the write bit. The command captures
   ``TBL_ADDR`` and ``TBL_DATA`` at this write, and ``TBL_STATUS.BUSY`` and
   ``STATUS.TBL_BUSY`` are set.
#. The command waits for a slot (see `Launch, timing and serial execution`_),
   launches and commits in the slot pipeline. ``BUSY`` then clears, and for a read
   ``TBL_DATA`` holds the record, with unused bits zero. Outside the init sweep
   and write-buffer stalls, ``BUSY`` clears within 300 cycles of the ``TBL_CMD``
   write.

A command that names another table, writes a read-only table, reads a write-only
table or gives an address beyond the table's full-size depth sets ``BAD_CMD``, does
nothing and does not launch. In a reduced-size configuration, an address within the full-size depth but
beyond the configured one launches, changes nothing and ends with ``BAD_CMD``.
The command keeps its own copy of the table, address and record from its
``TBL_CMD`` write, so software can write the next record and address while it is
busy. A write to ``TBL_ADDR`` while a command is busy is taken at once, and so is
a write to ``TBL_DATA`` while a write command is busy. A write to ``TBL_DATA``
while a read command is busy answers ``SLVERR`` and changes nothing, because the
read's result will take ``TBL_DATA`` when ``BUSY`` clears. Software that loads
records back to back therefore polls ``BUSY`` only before ``TBL_CMD``.

.. table:: Table commands

   ========  ==  ====  ======  ==========================================================
   Table     Id  Read  Write   Address and notes
   ========  ==  ====  ======  ==========================================================
   ACCOUNT   0   yes   yes     account
   LIMIT     1   yes   yes     limit record index
   GROUP     2   yes   yes     group
   SYMBOL    3   yes   yes     symbol. A write takes the valid flag, codes, collar,
                               reference valid and reference price from the data, and
                               sets the reference time to ``time_ns`` of its launch
                               cycle. Data bits [153:90] are ignored.
   LOCK      4   yes   clears  account. A read returns the lock bit in bit 0. A write
                               clears the lock and ignores the data.
   EXPOSURE  5   yes   yes     account. A write replaces the record.
   POSITION  6   yes   yes     account. A read takes the symbol in ``TBL_DATA[0]``
                               bits [15:0] and gives ``NOT_FOUND`` and zero data when
                               the pair has no entry. A write takes the symbol in
                               ``TBL_DATA[15]`` bits [15:0] and the record from bit 0,
                               replaces the pair's entry or creates it where a new key
                               is placed (see `Working orders`_). It gives ``NOT_FOUND``
                               and writes nothing when the pair has no entry and both
                               candidate sets are full. A pair not found beside a
                               candidate set that reads with a double-bit error goes
                               into that set instead (see `Recovery`_).
   ORDER     7   yes   retire  handle. For a ``FREE`` record a read gives only the state
                               and generation. A write retires the handle (see
                               `Recovery`_).
   INDEX     8   no    block   sub-table in bit 15, set in bits [12:0]. Bits between
                               the set and bit 15 must be 0, or the command is
                               refused. A write makes each way of the bucket that
                               reads with a double-bit error hold an entry that no
                               request matches. The way stays taken until the order
                               that held it closes, which empties it as usual, or
                               until reset, and a way that held no order stays taken
                               until reset.
   WASH      10  yes   empty   sub-table in bit 15, set in bits [11:0]. Bits between
                               the set and bit 15 must be 0, or the command is
                               refused. ``TBL_DATA[0]`` selects the way in bits
                               [2:0], the side in bit 3 (0 buy, 1 sell) and the slot
                               in bits [7:4]. For an empty way only the entry-valid
                               bit is defined, and for an empty slot only its valid
                               bit. A write empties the selected way, or the whole
                               set when its tag word reads with a double-bit error.
   BUCKET    11  no    reset   account. A write sets the word to its reset value and
                               ignores the data.
   EXECID    12  no    empty   set. A write empties the set and ignores the data.
   LOCATE    14  no    adds    account. ``TBL_DATA`` bits [47:0] hold a signed delta
                               and ``TBL_DATA[15]`` bits [15:0] the symbol, as for a
                               POSITION write. See `Locate command`_.
   ========  ==  ====  ======  ==========================================================

Locate command
--------------

A LOCATE command adds its delta to the locate of one (account, symbol) pair, as
one operation in the slot pipeline on the pair's position word, so it is atomic
between operations. A delta is used rather than a new value because fills
consume the locate while software works, and a read followed by a write would
lose them. The sum saturates at -2^47 and 2^47-1. The command never rebuilds a
word that it cannot read, because a delta carries no record to restore.

.. table:: Outcomes of a LOCATE command

   ============================================  ===========================================
   Position sets of the pair                     Outcome
   ============================================  ===========================================
   The pair is found in a set that reads         The locate becomes locate + delta, and every
   without a double-bit error                    other field stays. ``DOUBLE`` is set when
                                                 the other set reads with a double-bit error.
   Not found, no set with a double-bit error,    The entry is created where a new key is
   room in a set                                 placed (see `Working orders`_), with the
                                                 delta as its locate and every other field
                                                 zero.
   Not found, a set reads with a double-bit      ``DOUBLE``. Nothing is written.
   error
   Not found, both sets full                     ``NOT_FOUND``. Nothing is written.
   ============================================  ===========================================

A pair held only in a set that reads with a double-bit error counts as not
found. ``SINGLE`` is set when a word was corrected, and every finding is
reported as for any operation. Restoring a damaged set remains the POSITION
write's job. A POSITION read returns the locate and the open short with the
rest of the record, and a POSITION write sets them with it.

Atomic limit update
-------------------

A write to ACCOUNT, LIMIT, GROUP or SYMBOL replaces the whole record in one
operation, at the stage where orders read that table. Every order launched before
the command sees the old record in full, and every order launched after it sees
the new one in full. A new limit set therefore takes effect between two orders,
and no order ever sees half of it. These commands usually share a cycle with an
event, so they cost no order slot. The commands on the other tables take a slot
of their own.

Table data layouts
------------------

The layouts are the record layouts of ``sur_defs.vh``, placed in ``TBL_DATA`` from
bit 0. Unlisted bits read as zero and are ignored on write.

.. table:: Record layouts in TBL_DATA

   ========  =========  ===============  ==================================================
   Record    Bits       Field            Meaning
   ========  =========  ===============  ==================================================
   ACCOUNT   [0]        valid            The account exists.
   ACCOUNT   [1]        kill             Account kill switch.
   ACCOUNT   [13:2]     group            Beneficial-owner group.
   ACCOUNT   [25:14]    limit            Index of its limit record.
   ACCOUNT   [26]       long sale        Long sales must be covered by the net position
                                         (``LONG_SALE``).
   LIMIT     [31:0]     max quantity     Maximum order quantity.
   LIMIT     [95:32]    max notional     Maximum order notional.
   LIMIT     [159:96]   max open buy     Maximum open buy notional.
   LIMIT     [223:160]  max open sell    Maximum open sell notional.
   LIMIT     [287:224]  credit           Credit limit.
   LIMIT     [351:288]  max position     Maximum position in shares, signed.
   LIMIT     [367:352]  max working      Maximum number of working orders.
   GROUP     [1:0]      policy           Wash policy, 0 REJECT_NEW, 1 CANCEL_OLD, 2 BOTH.
   SYMBOL    [0]        valid            The symbol exists.
   SYMBOL    [4:1]      lot code         Must equal the descriptor's lot code.
   SYMBOL    [8:5]      tick code        Must equal the descriptor's tick code.
   SYMBOL    [24:9]     collar           Collar in basis points.
   SYMBOL    [25]       ref valid        A reference price is present.
   SYMBOL    [89:26]    ref price        Reference price, signed.
   SYMBOL    [153:90]   ref time         ``time_ns`` when the reference was set. Ignored on
                                         write.
   LOCK      [0]        locked           The account is locked (read only).
   EXPOSURE  [63:0]     open buy         Reserved notional of live buys.
   EXPOSURE  [127:64]   open sell        Reserved notional of live sells.
   EXPOSURE  [191:128]  credit use       Executed notional, saturating at 2^64-1.
   EXPOSURE  [207:192]  working          Number of live orders.
   EXPOSURE  [219:208]  working group    Group the live orders were accepted under.
   POSITION  [63:0]     net              Executed net position in shares, signed, buys
                                         positive.
   POSITION  [127:64]   open buy         Sum of the leaves of live buys.
   POSITION  [191:128]  open sell        Sum of the leaves of live sells, short sales
                                         included.
   POSITION  [239:192]  locate           Located shares still available, signed.
   POSITION  [287:240]  open short       Sum of the leaves of live short sales.
   ORDER     [2:0]      state            Order state code.
   ORDER     [19:3]     generation       Generation of the handle.
   ORDER     [23:20]    session          Session.
   ORDER     [24]       side             0 buy, 1 sell.
   ORDER     [25]       market           1 for a market order.
   ORDER     [26]       replacement      A replacement not yet confirmed by its replace
                                         ack.
   ORDER     [27]       short            A short sale (side code 3). Side is then 1.
   ORDER     [47:32]    account          Account.
   ORDER     [63:48]    symbol           Symbol.
   ORDER     [79:64]    link             Handle of the other order of a replace, set when
                                         the replace is accepted.
   ORDER     [95:80]    index way        Bit 82 the index sub-table, bits [81:80] the way.
   ORDER     [127:96]   quantity         Quantity of the request that created the order.
   ORDER     [159:128]  leaves           Leaves quantity.
   ORDER     [191:160]  last exec ID     Execution ID of the last applied report.
   ORDER     [255:192]  price            Limit price, or the market bound *B*.
   ORDER     [319:256]  reservation      Reserved notional, leaves times price.
   ORDER     [383:320]  client order ID  Client order ID.
   WASH      [25:0]     key              ``{group[11:0], symbol[13:0]}`` of the entry.
   WASH      [26]       entry valid      The way holds an entry.
   WASH      [134:32]   slot             The selected slot, as in `Wash matching`_.
   ========  =========  ===============  ==================================================

Reset
=====

A reset loses every table's contents, every queue and every operation in flight,
and no verdict leaves for a packet whose verdict had not left before reset. When
the internal reset ends, the init sweep writes every word of every table with zero
data and valid check bits, four banks at a time, and builds the free list. It
takes at most 8,400 cycles at full size (the largest table, 32,768 order records,
takes 8,192), and ``STATUS.INIT_DONE`` rises when it ends. At reduced sizes it is
shorter.

.. table:: State after reset and the init sweep

   =============================  =========================================================
   Item                           State
   =============================  =========================================================
   ACCOUNT, LIMIT, GROUP, SYMBOL  Zero. Every account and symbol is invalid, every limit is
                                  0 and every group's policy is REJECT_NEW.
   LOCK                           No account locked.
   EXPOSURE, POSITION             Zero. No position entry exists.
   ORDER, INDEX, FREE             Every record ``FREE`` with generation 0, the index empty,
                                  the free list holding handles 0 to ``ORDERS``-1 in
                                  increasing order.
   WASH, EXECID                   Empty. Every filter set's round-robin pointer at way 0.
   BUCKET                         Every account bucket full, every repeat fingerprint zero.
   Session buckets                Full. The refill counter *R* is 0 and *N* is set at the
                                  end of the sweep.
   Queues, buffers                Every queue, write buffer and pipeline stage empty.
   Sequence numbers               Every session expects 1.
   Stamp counters                 Zero.
   Registers                      Reset values of `Registers`_.
   =============================  =========================================================

Until software writes the tables, every packet that passes the sanitizer is
rejected with ``ACCOUNT_UNKNOWN`` or a later reason, because every account is
invalid.
