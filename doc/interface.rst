Soissons-PTR interface specification
====================================

The gate sits on an order stream between the strategy engines and the order-entry engine.
Every message that enters on the order port leaves as exactly one passed order on the pass port
or one 32-byte reject record on the reject port, in input order, at a fixed latency. This note
specifies everything that can be seen at the ports and registers of the Gate build
(``sptr_gate``). The Gate-X build adds the execution-report port and is specified in its own
section.

All multi-byte fields are little-endian. On every 64-bit stream, byte ``i`` of a beat is
``tdata[8*i+7:8*i]``, and the first byte of a message is byte 0 of its first beat.

Ports
-----

There is one clock and one reset. Every stream port follows AXI4-Stream, and the register port
follows AXI4-Lite without ``awprot`` and ``arprot``.

============================ ===== ====== ==============================================
port                         dir   width  description
============================ ===== ====== ==============================================
``clk``                      in    1      clock, 480 MHz target
``rst_n``                    in    1      asynchronous reset, active low
``s_ord_tvalid``             in    1      order stream
``s_ord_tready``             out   1
``s_ord_tdata``              in    64
``s_ord_tkeep``              in    8
``s_ord_tlast``              in    1
``m_pass_tvalid``            out   1      passed orders, 8 beats each
``m_pass_tready``            in    1
``m_pass_tdata``             out   64
``m_pass_tkeep``             out   8      always all ones
``m_pass_tlast``             out   1      set on the eighth beat
``m_rej_tvalid``             out   1      reject records, one beat each
``m_rej_tready``             in    1
``m_rej_tdata``              out   256
``m_rej_tkeep``              out   32     always all ones
``m_rej_tlast``              out   1      always set
``s_axil_awaddr``            in    12     register port
``s_axil_awvalid``           in    1
``s_axil_awready``           out   1
``s_axil_wdata``             in    32
``s_axil_wstrb``             in    4
``s_axil_wvalid``            in    1
``s_axil_wready``            out   1
``s_axil_bresp``             out   2
``s_axil_bvalid``            out   1
``s_axil_bready``            in    1
``s_axil_araddr``            in    12
``s_axil_arvalid``           in    1
``s_axil_arready``           out   1
``s_axil_rdata``             out   32
``s_axil_rresp``             out   2
``s_axil_rvalid``            out   1
``s_axil_rready``            in    1
============================ ===== ====== ==============================================

The top has three parameters, ``INSTR_AW`` (14), ``ACCT_AW`` (12) and ``ISSUER_AW`` (10),
which set the table sizes to 2\ :sup:`AW` entries. The defaults are the full sizes. Tests and
layout may use smaller values, and every rule below holds for any size.

Order message
-------------

An order is 64 bytes in 8 beats with ``tkeep`` all ones on every beat and ``tlast`` on the
eighth beat. The CRC is the CRC-32 of IEEE 802.3 (the value zlib's ``crc32`` returns) over
bytes 0 to 59, stored little-endian in bytes 60 to 63. Beats are numbered from 0 in the table
below.

======= ====== ===== ======================================================================
bytes   beat   bits  field
======= ====== ===== ======================================================================
0       0      8     type, 0x01
1       0      8     length, 64
2-3     0      16    account
4-7     0      32    sequence number
8-9     1      16    instrument
10      1      8     side, 0 buy, 1 sell
11      1      8     reserved
12-15   1      32    price, clean per 100 face in units of 1e-6
16-20   2      40    quantity, face in currency units
21-23   2      24    reserved
24-27   3      32    settlement date word
28-31   3      32    reserved
32-39   4      64    client order ID
40-41   5      16    handle field, reserved in the Gate build
42-59   5-7    144   reserved
60-63   7      32    CRC-32
======= ====== ===== ======================================================================

A date word holds the year in bits 31:16, the month in bits 15:8 and the day in bits 7:0, so
2026-12-21 is 0x07EA0C15. The same format is used in the tables and registers.

Reserved bytes are not checked. They are covered by the CRC and passed through unchanged.

Reject record
-------------

A reject record is one 256-bit beat.

======= ===== ============================================================================
bytes   bits  field
======= ===== ============================================================================
0-7     64    client order ID, bytes 32 to 39 of the message, zero if it has fewer than 5 beats
8-15    64    principal in cents
16-23   64    accrued interest in cents
24-27   32    sequence number, bytes 4 to 7 of the message
28-29   16    ingress count, the message's position since reset modulo 65,536, first 0
30      8     stored beats, min(beats, 8)
31      8     reason code
======= ===== ============================================================================

Fields are taken from the beats as received, whatever ``tkeep`` says. Principal and accrued
are zero for every reason from FRAMING to UNSUPPORTED, because the inputs are untrusted or the
calculation is undefined, and carry the computed values for every later reason.

Message rules
-------------

A message is every beat up to and including the first beat with ``tlast`` set. Only its first
8 beats are stored. Its verdict at the input is the first of these that applies:

* FRAMING: fewer than 8 beats, ``tlast`` clear on the eighth beat, ``tkeep`` not all ones on
  any of the first 8 beats, type not 0x01, length not 64, or side above 1. Beats after the
  eighth beat of a message without ``tlast`` on it are accepted and dropped, up to and
  including its ``tlast``.
* CRC: the CRC-32 of bytes 0 to 59 differs from bytes 60 to 63.
* SEQUENCE: the sequence number is not strictly greater than the last accepted one, as unsigned
  32-bit numbers.

The last accepted sequence number is zero after reset, so sequence numbers start at 1. It is
replaced by the sequence number of every message that passes all three checks, whatever that
message's later outcome, and software can set it through ``SEQ_LAST``.

A message that passes the three checks is priced and checked against the tables and limits.
Every other message is rejected with its input verdict.

Timing
~~~~~~

Cycle 0 of a message is the cycle in which its first beat is accepted. Its anchor is the
cycle in which its last beat is accepted, or its eighth beat if it has more than 8. Its due
cycle is

    due = anchor + 49 - min(beats, 8)

so a message whose first 8 beats (or all its beats, if fewer) arrive in consecutive cycles is
due at cycle 48. Each idle cycle between its first beat and its last stored beat moves the due
cycle one cycle later. The first output beat of a message is offered (``tvalid`` rises) in its
due cycle and, when the port is ready, accepted in that cycle. With both output ports ready,
the first output beat of every message therefore leaves exactly 48 cycles after its first input
beat on gap-free input.

A passed order is sent as 8 beats with ``tvalid`` held until the last beat is accepted. A
record that cannot leave in its due cycle because of backpressure leaves as soon as the ports
allow. Record k+1 is offered on either port only from the cycle after record k's last beat is
accepted, so the two ports together keep input order. A long stall never releases a record
before its due cycle and never holds it back after the stall ends.

Input flow control
~~~~~~~~~~~~~~~~~~

``s_ord_tready`` is low during reset and until the table sweep has ended. After that it falls
only between messages, never after the first beat of a message has been accepted, and only
when fewer than 8 beats of the 64-beat hold ring are free. With both output ports ready, it
never falls under any mix of messages, orders at one every 8 cycles, single-beat messages in
every cycle and table commits among them.

A message takes 8 beats of the ring when its first beat is accepted and gives back the
8 − min(beats, 8) that it does not store when its last beat is accepted. Its stored beats are
free again when the last beat of its record is accepted at the output port.
``s_ord_tready`` is registered, so between messages it is high in a cycle exactly when at
least 8 beats were free at the end of the cycle before, and a record whose last beat is
accepted in cycle t can raise it in cycle t + 1. The entry of the 64-entry descriptor queue
is freed before the record is offered. Every message holds at least one ring beat until its
record has left, and at most 57 messages can hold ring beats at once, so the queue never holds
``s_ord_tready`` low.

Pricing
-------

Quantity Q is face in currency units, price P is clean per 100 face in units of 1e-6, and the
instrument's coupon C is annual percent in units of 1e-6. Amounts are in cents.

* principal = floor(Q × P / 10\ :sup:`6`)
* accrued = floor(Q × C × N / (D × 10\ :sup:`6`))
* notional = principal + accrued

Both are exact for every input. N is the day count from the accrual start to the settlement
date and D the day basis:

=============== ===== ======================================================================
convention      code  N and D
=============== ===== ======================================================================
30/360 bond     0     D1 = 31 becomes 30; D2 = 31 becomes 30 when D1 is then 30; D = 360
30E/360         1     D1 = 31 and D2 = 31 become 30; D = 360
ACT/360         2     actual days; D = 360
ACT/365 Fixed   3     actual days; D = 365
ACT/ACT ICMA    4     actual days; D = frequency × days from previous to next coupon date
=============== ===== ======================================================================

For the two 30/360 conventions N = 360 × (Y2 − Y1) + 30 × (M2 − M1) + (D2 − D1), with the
accrual start as Y1-M1-D1 and the settlement as Y2-M2-D2. Convention codes 5 to 7 are
undefined and rejected as UNSUPPORTED.

Coupon dates
~~~~~~~~~~~~

The frequency code gives f payments a year (code 0, 1, 2, 3 for f = 1, 2, 4, 12) and a
period of p = 12 / f months. The coupon dates are C\ :sub:`k`, for every integer k, in the
month that lies k × p months before the maturity month. The day of C\ :sub:`k` is the last
day of that month when the end-of-month flag is set, and otherwise the maturity day, clamped
to the month's length. The previous coupon date is the latest C\ :sub:`k` not after the
settlement date, and the next coupon date is the C\ :sub:`k` that follows it. This applies
whatever the settlement's relation to maturity, so derived dates may lie outside the valid
date range.

The accrual start is the previous coupon date, except when settlement is before the first
coupon date of the instrument, when it is the dated date. In that case ACT/ACT ICMA is
rejected as UNSUPPORTED, and every other convention accrues from the dated date over the whole
span, however long. A settlement exactly on a coupon date has N = 0. On or after the first
coupon date the start is the previous coupon date even where the table's dates make it
precede the dated date.

Valid dates run from 1900-01-01 to 2299-12-31 in the Gregorian calendar, with months of their
usual lengths and leap years every fourth year except centuries not divisible by 400.

Checks and reason codes
-----------------------

A message passes only when every check passes. Its reason is the first failing check in this
table, which is also the code in the record.

====== =================== ===============================================================
code   reason              cause
====== =================== ===============================================================
0      PASS                counters only
1      FRAMING             see message rules
2      CRC                 see message rules
3      SEQUENCE            see message rules
4      KILL_GLOBAL         global kill engaged
5      PARITY              parity error on any table or state word read for the order
6      UNKNOWN             account or instrument field at or above its table size; account,
                           instrument or the instrument's issuer disabled; issuer at or
                           above its table size
7      KILL_ACCOUNT        the account's kill flag
8      DATE_QTY            settlement, business, maturity, dated or first coupon date
                           invalid; settlement before the dated date; zero quantity
9      UNSUPPORTED         convention code above 4; ACT/ACT ICMA with settlement before the
                           first coupon date
10     SETTLE_WINDOW       settlement before the business date or more than 30 days after it
11     SETTLE_WEEKEND      settlement on a Saturday or Sunday
12     SETTLE_MATURITY     settlement not before maturity
13     MAX_FACE            quantity above the account's maximum order face
14     PRICE_COLLAR        \|P − reference\| × 10,000 > collar × reference
15     MAX_NOTIONAL        notional above the account's maximum order notional
16     RATE                token bucket empty
17     ACCOUNT_LIMIT       open notional of the order's side + notional above its limit
18     ISSUER_LIMIT        issuer open notional + notional above its limit
19     NO_HANDLE           Gate-X only, no free handle
====== =================== ===============================================================

A parity error counts only for a word of a table or state RAM whose index is in range for
the order, so an order with an account field out of range is UNKNOWN, not PARITY. A notional
that takes an exposure exactly to its limit passes.

When an order passes, its notional is added to the open notional of its side in its account
and to the open notional of its issuer, and one token is taken from its account's bucket.
Nothing else changes state, except the bucket refill below and the last accepted sequence
number.

Token buckets
~~~~~~~~~~~~~

Each account has a bucket of a 16-bit level and a 48-bit last tick. The tick counter is 48
bits and counts from zero after reset. In every cycle the prescale counter is compared with
``PRESCALE``; when it is equal or greater the prescale counter returns to zero and the tick
counter advances by one, and otherwise the prescale counter advances by one.

Every order that issues a pricing job with its account field in range refills its bucket with
T, the tick counter's value in the order's job cycle (anchor + 3):

* e = min(T − last, 65,535), taken as 0 if T < last;
* level = min(burst, level + e × rate);
* RATE fails if the level is zero;
* the bucket is written back as (level − 1 if the order passes, else level; T).

A burst lowered by a commit therefore caps the level at the account's next order.

A bucket whose word fails parity makes PARITY the order's reason unless the global kill comes
first, and is written back as an empty bucket at T by every order that reads it, whatever its
reason. After the sweep every bucket is (0, 0).

Exposure
~~~~~~~~

Each account holds an open buy and an open sell notional and each issuer an open notional, all
64-bit, zero after the sweep. Orders only add to them. Software reads, sets and adjusts them
through the exposure-access registers. An adjustment adds a signed 64-bit value and saturates
at zero and at 2\ :sup:`64` − 1.

Tables
------

The instrument, account and issuer tables are written by software through staging registers
and a commit command. Each entry is committed whole, so an order sees one whole entry, old or
new. After reset every entry is disabled and zero.

Instrument staging words:

====== ======= =============================================================
word   bits    field
====== ======= =============================================================
0      0       enabled
0      3:1     convention code
0      5:4     frequency code
0      6       end-of-month flag
0      25:16   issuer
1      31:0    coupon, annual percent in units of 1e-6
2      31:0    maturity date word
3      31:0    dated date word
4      31:0    first coupon date word
5      31:0    reference price, in the units of the order price
6      15:0    collar in basis points
====== ======= =============================================================

Account staging words:

====== ======= =============================================================
word   bits    field
====== ======= =============================================================
0      0       enabled
0      1       kill
1-2    39:0    maximum order face (word 1 low 32 bits, word 2 bits 7:0)
3-4    63:0    maximum order notional, cents (word 3 low)
5-6    63:0    open buy limit, cents
7-8    63:0    open sell limit, cents
9      15:0    token rate, tokens a tick
10     15:0    token burst, tokens
====== ======= =============================================================

Issuer staging words: word 0 bit 0 enabled, words 1 and 2 the 64-bit notional limit.

Staging and read-back registers hold only the listed bits, and the others read as zero.

Registers
---------

The register port answers from the first cycle after reset. A read of an unmapped address
returns zero with DECERR. A write to an unmapped address is ignored with DECERR, and a write to
a read-only register is ignored with SLVERR. Writes honour ``wstrb`` byte by byte, except that
a command register acts only on a write with all four strobes set and answers SLVERR to any
other. Address bits 1:0 are ignored, so an unaligned address reaches the word that contains it.
The data of a write is taken only after its address, at least one cycle later, and the timing
rules below count from the data handshake, called the write handshake.

============ ============== ==== ===================================================
address      name           type description
============ ============== ==== ===================================================
0x000        ID             RO   0x53505452
0x004        BUILD          RO   zero in the Gate, see Gate-X
0x008        CONTROL        RW   bit 0 global kill, set by reset
0x00C        STATUS         RO   see below
0x010        PARITY         RW1C first parity error since clear: bit 0 valid (write 1 to
                                 clear), bits 7:4 table, bits 31:16 index
0x014        INJECT         RW   bit per table, see below
0x018        BUSDATE        RW   business date word, zero after reset
0x01C        SEQ_LAST       RW   last accepted sequence number
0x020        PRESCALE       RW   tick prescaler, zero after reset
0x024        TICK_LO        RO   tick counter bits 31:0; a read latches bits 47:32
0x028        TICK_HI        RO   bits 47:32 latched by the last TICK_LO read
0x100-0x118  INS_STAGE      RW   instrument staging words 0 to 6
0x140-0x168  ACC_STAGE      RW   account staging words 0 to 10
0x180-0x188  ISS_STAGE      RW   issuer staging words 0 to 2
0x1C0        INS_CMD        CMD  instrument command
0x1C4        ACC_CMD        CMD  account command
0x1C8        ISS_CMD        CMD  issuer command
0x200-0x218  INS_RDBK       RO   instrument read-back words 0 to 6
0x240-0x268  ACC_RDBK       RO   account read-back words 0 to 10
0x280-0x288  ISS_RDBK       RO   issuer read-back words 0 to 2
0x300        XACC_CMD       CMD  exposure-access command
0x304        XACC_STATUS    RO   bit 0 busy, bit 1 parity error in the last access
0x310-0x31C  XACC_A, XACC_B RW   operands A and B, 64 bits each, low word first
0x320-0x32C  XACC_RA, RB    RO   results A and B, 64 bits each, low word first
0x400-0x44C  COUNT          RO   one 32-bit counter per reason code, code 0 for passes
============ ============== ==== ===================================================

Reset sets every register of this map to zero except ID, BUILD and the kill bit of CONTROL.
The staging, operand and read-back registers, XACC_RA and XACC_RB, and the parity bits of the
command registers and of XACC_STATUS therefore read as zero until they are written or loaded
by a command.

A TICK_LO read returns the tick counter's value in the cycle of its address handshake and
latches bits 47:32 of that same value for TICK_HI.

STATUS bits: 0 the sweep has ended, 1 PARITY valid, 2 to 4 the instrument, account and issuer
commands busy, 5 the exposure access busy.

Table IDs, used by PARITY and INJECT: 0 instrument, 1 account config, 2 issuer config,
3 account exposure, 4 issuer exposure, 5 token bucket.

Table commands
~~~~~~~~~~~~~~

A write to a table's command register takes bits 15:0 as the index and bit 31 as the
operation, 0 for commit and 1 for read-back. A read returns bit 0 busy and bit 1 the parity
error of the last read-back. When a commit is accepted, the index and every staging word of
that table are copied, so software can stage the next entry at once. A further command to the
same table is stalled (its write is not accepted) until the pending one has been written, which
waits for the end of the sweep after reset. Once the sweep has ended, busy clears at most
8 cycles after the command's write handshake, whatever the traffic. A read-back
fills the table's read-back registers with the entry as stored and sets the parity bit when
its word fails parity. An index at or above the table size is ignored and completes at once,
leaving the read-back registers as they were.

A commit of table t takes effect for every order whose second beat is accepted after busy is
seen clear. An order whose table lookup precedes the command's write handshake sees the old
entry. In between, the order sees either the whole old or the whole new entry.

Parity injection
~~~~~~~~~~~~~~~~

The instrument, account and issuer entries are read for every message with at least two
beats, the issuer at the index held in the instrument entry just read. The bucket and the two
exposure words are read for every order that issues a pricing job and whose index is in range.
When several reads fail parity in one cycle, PARITY records the lowest table ID. For the
PARITY reason an issuer word counts only when the instrument field and the issuer index are
both in range, and an account, exposure or bucket word only when its own index is in range.
An index at or above its table size reads no entry and sets no PARITY.

INJECT bit t makes the next write of a word of table t store inverted parity, and then
clears. For tables 0 to 2 the bit is taken by the next commit command of that table, and for 3
and 4 by the next exposure-access set or adjust command of that target, when the command is
accepted, even if the command then writes nothing. For 5 it is taken by the next bucket write
of any order, including the rewrite of a corrupt bucket. A write that clears bit t before it
has been taken withdraws the injection, and a command or bucket write in the cycle of that
write's handshake still takes it. Every read of a word whose
parity fails sets PARITY if it is not already valid. A word with bad parity is never written
back as valid except by its repair: a commit for table entries, an exposure-access set for
exposure words, and the empty bucket for bucket words.

Exposure access
~~~~~~~~~~~~~~~

A write to XACC_CMD takes bits 11:0 as the index, bit 16 as the target (0 account, 1 issuer)
and bits 18:17 as the operation (0 read, 1 set, 2 adjust). Operation 3 is ignored like an index
out of range. A read of XACC_CMD returns bit 0 busy and bit 1 the parity error of the last
access, as XACC_STATUS does. The operands are copied when the command is accepted, and a
further command is stalled until the access has completed. For an account, A is the open buy
and B the open sell notional, and for an issuer A alone is used. Read returns the word in RA
and RB. Set writes A and B and returns them. Adjust adds A and B as signed values with
saturation and returns the new values. RB is zero for an issuer. An access to a word with bad
parity sets the parity bit in XACC_STATUS and PARITY and returns the stored data; a set still
writes A and B, with good parity unless its injection bit was taken, while read and adjust
change nothing. An index at or above the table size is ignored and completes at once, leaving
RA, RB and the status bits as they were.

An access is ordered with the orders at the exposure stage. It applies after every order whose
anchor is 30 or more cycles before the command's write handshake (first beat 37 or more cycles
before, for an order without idle cycles) and before every later order. Once the sweep has
ended, busy clears at most 8 cycles after the write handshake, whatever the order traffic.

An order anchored 29 to 33 cycles before the handshake can reach the exposure stage only 2
cycles before or after the access. Such an access and an order of the same account or issuer
both apply, in the order given above, and the later one sees the result of the earlier. An
order checks its limit against the word that the access set or adjusted before it, and an
access reads or adjusts the word with the notional of an order that passed before it already
added.

Control timing
~~~~~~~~~~~~~~

A write to CONTROL, BUSDATE, PRESCALE or SEQ_LAST takes effect in the cycle after its write
handshake. The global kill and the business date are sampled in an order's job cycle
(anchor + 3). A SEQ_LAST write applies to every message whose anchor is at least 2 cycles after
the handshake and is replaced by any of them that passes its sequence check. A message anchored
earlier than that is checked against the old value and is ordered before the write, so the
written value stands. Bytes of a SEQ_LAST write whose strobe is clear keep the value SEQ_LAST
had in the cycle of the write handshake. That value includes the sequence number of every
message anchored 2 or more cycles before the handshake that passed its check, and of none
anchored later. The sequence number of a message anchored from one cycle before to one cycle
after the handshake is therefore lost from the unstrobed bytes too.

Counters
~~~~~~~~

A counter advances when a record of its reason, or a passed order for counter 0, has been
completely accepted at its output port. Counters wrap and are cleared by reset only. A read
includes every record whose last beat was accepted 1 or more cycles before the read's address
handshake, and no later one.

Reset and the sweep
-------------------

``rst_n`` is asserted asynchronously and deasserted through a synchronizer. Reset clears all
control state: the kill is engaged, the business date, prescaler, tick and sequence state are
zero, counters and status are clear, and every message in flight is lost. While ``rst_n`` is
low every port is not ready and no output is valid. After reset a sweep writes every word of
every table and state RAM to a disabled, zero value with correct parity; it takes
2\ :sup:`max(INSTR_AW, ACCT_AW, ISSUER_AW)` cycles plus a few. Until it ends
``s_ord_tready`` stays low. The register port answers throughout; commands issued during the
sweep wait for its end, and status bit 0 rises when it ends.

A reset of the gate alone cuts the transfers on its stream ports. A reject record offered and
not yet accepted is withdrawn. A pass that reset cuts is not completed, so the consumer of
``m_pass`` is reset with the gate or drops the beats up to the next ``tlast``. An order cut at
``s_ord`` arrives after the sweep as a short message and is rejected as FRAMING, with its
record's fields taken from those beats.

Gate-X
------

The Gate-X build (``sptr_gate_x``) adds an execution-report port to the Gate. Every order that
passes is stamped with a 14-bit handle, and the gate keeps an open-order entry and a
reservation for that handle until a report from the venue closes it. Reports release reserved
notional from the account's open side and from the issuer, and book filled notional to the
account. Everything specified above for the Gate build also holds in Gate-X unless this section
says otherwise.

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

Gate-X has every port of the Gate build and one more input stream:

============================ ===== ====== ==============================================
port                         dir   width  description
============================ ===== ====== ==============================================
``s_exe_tvalid``             in    1      execution reports, 4 beats each
``s_exe_tready``             out   1
``s_exe_tdata``              in    64
``s_exe_tkeep``              in    8
``s_exe_tlast``              in    1
============================ ===== ====== ==============================================

A fourth parameter, ``HANDLE_AW`` (14), sets the number of handles to 2\ :sup:`HANDLE_AW`. The
open-order table, the reservations and the free-handle list all have that many entries. Tests
use a small value to empty the free list.

``s_exe_tready`` is low during reset and until the sweep has ended, and high from then on. It
never falls, under any mix of reports, malformed reports and one-beat reports in every cycle,
with orders at one every 8 cycles and with both output ports ready.

Execution report
~~~~~~~~~~~~~~~~

A report is 32 bytes in 4 beats with ``tkeep`` all ones and ``tlast`` on the fourth beat.

======= ====== ===== ======================================================================
bytes   beat   bits  field
======= ====== ===== ======================================================================
0       0      8     type: 0x11 fill, 0x12 partial fill, 0x13 cancel, 0x14 venue reject
1       0      8     length, 32
2-3     0      16    handle field, the handle in bits 13:0
4-7     0      32    execution price, in the units of the order price
8-12    1      40    execution quantity, face in currency units
13-27   1-3    120   reserved
28-31   3      32    CRC-32 of bytes 0 to 27
======= ====== ===== ======================================================================

A report is every beat up to and including the first beat with ``tlast``. Its verdict at the
input is the first of these that applies:

* FRAMING: fewer than 4 beats, ``tlast`` clear on the fourth beat, ``tkeep`` not all ones on
  any of the first 4 beats, a type outside 0x11 to 0x14, or a length other than 32. Beats
  after the fourth beat of a report without ``tlast`` on it are accepted and dropped, up to and
  including its ``tlast``.
* CRC: the CRC-32 of bytes 0 to 27 differs from bytes 28 to 31.

Reserved bytes are not checked. A report carries no sequence number. The anchor of a report
is the cycle in which its last beat is accepted, or its fourth beat if it has more than 4.
A handle field at or above 2\ :sup:`HANDLE_AW` names no handle and is treated as a handle that
is not open. At the full size that is any field with bit 14 or 15 set.

Handles and stamping
~~~~~~~~~~~~~~~~~~~~

After the sweep the free-handle list holds every handle in ascending order, handle 0 at the
head. An order that passes takes the handle at the head, and a report that closes an order
appends its handle at the tail. The list is first in, first out, so the handle of every pass
follows from the order of these events.

The list has 2\ :sup:`HANDLE_AW` positions, numbered from 0, which PARITY reports as the
index of table 9. After the sweep handle h is at position h. A take moves the head on by one
position, and a handle appended to a list of n handles is written n positions after the head,
both modulo 2\ :sup:`HANDLE_AW`.

A pass carries its handle in bytes 40 and 41, with the handle in bits 13:0 of the
little-endian field and bits 15:14 zero, and its bytes 60 to 63 hold the CRC-32 of the new
bytes 0 to 59. Every other byte is identical to the input. The input's handle field may hold
any value and takes no part in the checks. The gate forms the new CRC from the input CRC and
the XOR of the input and stamped handle fields, through the CRC's constant linear map, and
never computes a CRC over the outgoing message. Reject records are the same as in the Gate.

Open orders and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When an order passes, its notional is added to its account side and its issuer as in the Gate,
one token is taken from its bucket, and in addition:

* it takes the handle at the head of the free list;
* the handle's open-order entry is written: open, side, account, instrument, the issuer read
  from the instrument entry by this order, remaining quantity equal to the order quantity,
  order price and settlement date;
* the handle's reservation is set to the order's notional.

An order that passes every other check while the free list is empty is rejected with
NO_HANDLE. An order that passes every other check while the handle at the head fails parity is
rejected with PARITY, and that handle is discarded (see the parity rules below). These two
checks apply only to an order that passes every other check, so an order rejected for any
other reason neither takes nor loses a handle. A rejected order changes no state, as in the
Gate.

A report that passes framing and CRC reads its handle's open-order entry. When the entry is
open, the report applies to it and issues two jobs into the pricing pipeline, with the
instrument and settlement date of the entry and the instrument entry as the report's lookup
reads it:

* A prices the execution quantity Q at the execution price. For a cancel or a venue reject Q is
  taken as 0.
* B prices the remaining quantity after the report at the order price. B is 0 for a report that
  closes the order.

Each is principal plus accrued in cents, as for an order. The filled net notional of the
entry's account is a signed 64-bit value, buy positive: A is added for a buy order and
subtracted for a sell order, saturating at −2\ :sup:`63` and 2\ :sup:`63` − 1.

With R the handle's reservation and d = R − B, the reservation becomes B and d is released when
d ≥ 0. Otherwise the reservation stays R and nothing is released. A release is subtracted from
the open notional of the entry's side in the entry's account and from the open notional of the
entry's issuer, each saturating at zero. Because B is 0 for a closing report, a closed order
releases exactly its remaining reservation, and the reservations it released over its life add
up to its notional at the pass. The handle returns to the tail of the free list after the
report's exposure commit.

The pricing of a report is invalid when its instrument word fails parity or the entry's
instrument is at or above the table size, or when the entry's
settlement date or the instrument's maturity, dated or first coupon date is invalid, the
settlement is before the dated date, or a condition of UNSUPPORTED holds. Enable flags, kills,
the business date and limits are not checked for reports.

Report table
~~~~~~~~~~~~

Q is the execution quantity and M the entry's remaining quantity. A report that applies
changes its entry once, at its classification. A closed entry has the open flag clear and
remaining quantity zero, and keeps its other fields.

.. list-table::
   :header-rows: 1
   :widths: 20 17 12 15 10 10 16

   * - report and handle state
     - open-order entry
     - reservation
     - account side and issuer
     - filled net
     - handle
     - counted as
   * - FRAMING verdict, any handle
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - stays
     - FRAMING
   * - CRC verdict, any handle
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - stays
     - CRC
   * - any type, handle field out of range, or entry not open (never opened, free, or closed
       by an earlier report)
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - stays
     - NOT_OPEN
   * - any type, entry fails parity
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - stays
     - ENTRY_PARITY
   * - fill, open, Q ≤ M
     - closed
     - 0
     - R released
     - ± A
     - returned
     - FILL
   * - partial fill, open, Q < M
     - remaining M − Q
     - min(R, B)
     - R − min(R, B) released
     - ± A
     - stays
     - PARTIAL
   * - partial fill, open, Q = M
     - closed
     - 0
     - R released
     - ± A
     - returned
     - PARTIAL
   * - fill or partial fill, open, Q > M (overfill)
     - closed
     - 0
     - R released
     - ± A, priced at Q as reported
     - returned
     - OVERFILL
   * - cancel, open
     - closed
     - 0
     - R released
     - unchanged
     - returned
     - CANCEL
   * - venue reject, open
     - closed
     - 0
     - R released
     - unchanged
     - returned
     - VENUE_REJECT

A rejected order takes no handle, so "order rejected" is not a state the gate can see. A
report that names the handle field of a rejected order is classified by the state of the
handle it names, which is normally not open. If that handle is open for another order, the
report applies to that order, because nothing in a report tells the two apart.

Each report is counted once, under the first outcome that applies in this order: FRAMING, CRC,
NOT_OPEN for a handle field out of range, ENTRY_PARITY, NOT_OPEN, EXPO_PARITY, UNPRICED, and
then the outcome of the table. A report's counter has advanced 48 cycles after its anchor.

Report parity
~~~~~~~~~~~~~

An open-order entry that fails parity drops the report and changes nothing, sets PARITY with
table 6 and the handle as index, and is counted as ENTRY_PARITY. Software repairs the entry by
a commit. A dropped report of a closing type (fill, cancel or venue reject) also adds one to
XLOST, because its handle, whose order the venue has closed, does not return to the free list
before the next reset. A dropped partial fill adds nothing. XLOST counts such reports, not handles, so
a second closing report on the same corrupt entry, or one on a corrupt entry whose handle is
free, adds one again.

A report whose pricing is invalid still reaches the exposure stage, with its open-order update
made and its pricing marked invalid. Nothing is booked to the filled net. A closing report
releases its whole reservation, sets it to zero and returns its handle. A partial fill keeps
its reservation and releases nothing. The report is counted as UNPRICED, so software knows of
the unbooked fill, and an instrument parity error also sets PARITY with table 0.

At the exposure stage a report uses four words: the reservation, the account word, the issuer
word and the account's filled net. When the reservation word is good, the reservation is
updated and the release is applied to the account word and to the issuer word, each only if
its parity is good. A word that fails parity is left as stored and software sets it through
the exposure access. The filled net is booked only if its word is good. When the reservation
word fails parity, nothing is released, and the reservation is rewritten with good parity as B
(0 for a closing report), which is its repair. A partial fill whose pricing is also invalid
has no B, so it leaves the corrupt reservation word as stored. In every case the open-order
update stands and a closing report returns its handle. The notional that a corrupt
reservation word held stays booked on the account side and the issuer, and software removes
it with an exposure-access adjust, taking the handle from PARITY. A report with any of the four words failing is counted as
EXPO_PARITY, and each failing word sets PARITY (tables 3, 4, 7 and 8). When several words of
one report fail, PARITY records the lowest table ID among them.

A report's exposure stage uses the values that its own classification produced (side,
account, issuer, closing or not), even when a later report or commit has changed the entry
since.

When the handle at the head of the free list fails parity, the order that would take it is
rejected with PARITY, PARITY records table 9 with the list position as index, and the handle
is discarded. It is lost until the next reset, and XLOST counts it. This is a stated
limitation.

Registers
~~~~~~~~~

These addresses, except BUILD, are mapped only in Gate-X. In the Gate build they are unmapped
and answer DECERR. Address rules and command behaviour are those of the register map above.

============ ============== ==== ===================================================
address      name           type description
============ ============== ==== ===================================================
0x004        BUILD          RO   bit 0 set, bits 12:8 ``HANDLE_AW``
0x030        XSTATUS        RO   bits 14:0 handles in the free list, bit 16 open-order
                                 command busy, bit 17 a handle was pushed to a full list
                                 (sticky until reset)
0x034        XLOST          RO   bits 14:0 handles lost to parity since reset, wrapping
0x1A0-0x1B4  OOT_STAGE      RW   open-order staging words 0 to 5
0x1CC        OOT_CMD        CMD  open-order command
0x2C0-0x2D4  OOT_RDBK       RO   open-order read-back words 0 to 5
0x480-0x4A8  XCOUNT         RO   one 32-bit counter per report outcome, code 0 first
============ ============== ==== ===================================================

A read of XSTATUS or XLOST includes every change made up to and including the cycle of its
address handshake. A closing report with anchor a returns its handle to the free list in a
cycle from a + 43 to a + 47, and a report that loses its handle to entry parity adds to XLOST
at a + 6. An order with anchor o takes the head of the list, or discards a head that failed
parity and adds to XLOST, at o + 35.

Report outcomes, which are also the counter index:

====== ================ ====================================================================
code   outcome          report
====== ================ ====================================================================
0      FILL             fill on an open handle, Q ≤ M
1      PARTIAL          partial fill on an open handle, Q ≤ M
2      CANCEL           cancel on an open handle
3      VENUE_REJECT     venue reject on an open handle
4      OVERFILL         fill or partial fill on an open handle, Q > M
5      NOT_OPEN         handle out of range or entry not open
6      FRAMING          see the report rules
7      CRC              see the report rules
8      ENTRY_PARITY     open-order entry failed parity, report dropped
9      UNPRICED         applied with invalid pricing
10     EXPO_PARITY      applied with a reservation, exposure or filled-net word failing
====== ================ ====================================================================

Report counters advance as described under the report table, wrap, and are cleared by reset
only.

Open-order staging words, also the read-back layout:

====== ======= =============================================================
word   bits    field
====== ======= =============================================================
0      0       open
0      1       side, 1 for sell
0      25:16   issuer
1      11:0    account
1      29:16   instrument
2-3    39:0    remaining quantity (word 2 low 32 bits, word 3 bits 7:0)
4      31:0    order price
5      31:0    settlement date word
====== ======= =============================================================

As for the tables, the staging and read-back registers hold only the listed bits, the others
read as zero, and reset clears them and the parity bit of OOT_CMD.

OOT_CMD works as a table command, with the handle as index. A commit writes the whole entry,
and a read-back returns the newest entry and sets the command's parity bit when it fails
parity. An index at or above
2\ :sup:`HANDLE_AW` is ignored and completes at once. A commit never adds a handle to the
free list or removes one. Software must commit an entry as open only for a handle whose order
is open at the venue. A commit that opens a handle that is in the free list can later put that
handle into the list twice; a push into a full list is discarded, does not take INJECT bit 9
and sets XSTATUS bit 17. Once the sweep has ended, OOT_CMD busy clears at most 12 cycles after
the command's write handshake, whatever the order and report traffic.

Table IDs 6 to 9 extend PARITY and INJECT: 6 open-order entry, 7 reservation, 8 filled net,
9 free-handle word. INJECT bit 6 is taken by the next OOT_CMD commit, bits 7 and 8 by the next
exposure-access set or adjust of that target, and bit 9 by the next handle pushed to the free
list, which is stored with inverted parity. Bit 6 is taken by a commit even when its index is
out of range, as for tables 0 to 2. A push in the cycle of an INJECT write's handshake takes
bit 9 as a bucket write takes bit 5.

The exposure access gains two targets. The target is bit 19 and bit 16 of XACC_CMD taken as a
two-bit number (bit 19 high): 0 account, 1 issuer, 2 reservation, 3 filled net. For the
reservation the index is bits 13:0, the handle, and A is the unsigned reservation. For the
filled net the index is bits 11:0, the account, and A is the signed value, with adjust
saturating at −2\ :sup:`63` and 2\ :sup:`63` − 1. RB is zero for both. Every other rule of the
exposure access holds. For targets 0 and 1, bits 13:12 of the index are ignored.

Reset
~~~~~

Reset and the sweep do in Gate-X what they do in the Gate, and the sweep also closes every
open-order entry, zeroes every reservation and filled net, and fills the free list with every
handle in ascending order. It takes 2\ :sup:`max(INSTR_AW, ACCT_AW, ISSUER_AW, HANDLE_AW)`
cycles plus a few. ``s_exe_tready`` stays low until it ends, and a report cut at ``s_exe``
arrives after it as a short report and is counted as FRAMING.

After a reset the gate knows no open order, while the venue may still report on handles it
issued before the reset. The global kill is engaged by reset, and software must release it
only once every order passed before the reset is closed at the venue and its reports have
drained. Until then no order passes, so no handle is open, and every such report is counted as
NOT_OPEN and changes nothing. Releasing the kill earlier would let a new order take a handle
that an old report then closes.

Where requests meet
~~~~~~~~~~~~~~~~~~~

Effects on exposure, reservations and filled net take place in the order in which orders,
reports and exposure accesses reach the exposure stage. Cycles below are counted from the
anchor of the report (a) and of the order (o). For messages without idle cycles, the order's
first beat is o − 7 and the report's a − 3.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - report and order of one account or one issuer
     - The order sees the report's release and booking when o ≥ a + 12, and does not when
       o ≤ a + 6. In between either happens, and the model accepts both. The report releases
       only its own reservation, so its own effects do not depend on the window except
       where a release saturates at zero.
   * - report and table commit
     - A report reads only the instrument table, at its lookup. It prices with the old entry
       when a is 7 or more cycles before the commit's write handshake, and with the new entry
       when its first beat is accepted after busy is seen clear. In between it sees one whole
       entry, old or new. Account and issuer commits do not touch reports. A closing report
       releases its whole reservation whatever the entry it priced with.
   * - report and exposure access
     - The access applies after every report with a 13 or more cycles before the command's
       write handshake and before every report whose first beat is accepted after busy is seen
       clear. In Gate-X the access also applies after every order with o 2 or more cycles
       before the handshake and before every order whose first beat is accepted after busy is
       seen clear. In between either order holds. Once the sweep has ended, busy clears at
       most 42 cycles after the handshake. In Gate-X these rules replace the ordering rule and
       the busy bound of the Exposure access section.
   * - two reports of one handle
     - Reports are at least 4 cycles apart. The later one always sees the entry and the
       reservation left by the earlier one, with no window.
   * - report on a handle whose order has passed its decision
     - The entry is written at the order's decision. It is open for every report with
       a ≥ o + 32 and has its previous state for every report with a ≤ o + 31. The pass
       leaves 48 cycles after the order's first beat, so a report can find the handle open
       before the venue has seen it.
   * - report and open-order commit on one handle
     - The commit applies after every report with a 6 or more cycles before the command's
       write handshake and before every report whose first beat is accepted after busy is
       seen clear. A report in between either sees the committed entry, or has written its
       own update before the commit, or drops its update because the commit was made after
       the report had taken its entry. In every case the committed entry stands, and the report is
       counted and has its exposure effects as it was classified. The commit also applies
       after the entry write of every order with o 34 or more cycles before the handshake.
   * - closing report and order when the free list is empty
     - The order takes the returned handle when o ≥ a + 15 and is rejected with NO_HANDLE
       when o ≤ a + 10. In between either happens.

Throughput
~~~~~~~~~~

With both output ports ready, Gate-X takes one report every 4 cycles alongside one order every
8 cycles indefinitely, and neither ``s_exe_tready`` nor ``s_ord_tready`` falls. The latency of
every order message stays exactly 48 cycles on gap-free input.
