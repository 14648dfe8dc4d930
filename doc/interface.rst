Soissons-PTR interface specification
====================================

The gate sits on an order stream between the strategy engines and the order-entry engine.
Every message that enters on the order port leaves as exactly one passed order on the pass port
or one 32-byte reject record on the reject port, in input order, at a fixed latency. This note
specifies everything that can be seen at the ports and registers of the Gate build
(``sptr_gate``). The Gate-X build adds the execution-report port and is specified in its own
section; it is not built yet.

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
allow. Record k+1 is not offered on either port before record k has been completely accepted,
so the two ports together keep input order. A long stall never releases a record before its
due cycle and never holds it back after the stall ends.

Input flow control
~~~~~~~~~~~~~~~~~~

``s_ord_tready`` is low during reset and until the table sweep has ended. After that it falls
only between messages, never after the first beat of a message has been accepted, and only
when 8 free beats of the 64-beat hold ring or a free entry of the 64-entry descriptor queue are
not available. With both output ports ready, it never falls under any mix of messages, orders
at one every 8 cycles, single-beat messages in every cycle and table commits among them.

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

A bucket whose word fails parity rejects the order with PARITY and is written back as an empty
bucket at T. After the sweep every bucket is (0, 0).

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

Bits not listed are ignored on commit and read back as zero.

Registers
---------

The register port answers from the first cycle after reset. A read of an unmapped address
returns zero with DECERR. A write to an unmapped address is ignored with DECERR, and a write to
a read-only register is ignored with SLVERR. Writes honour ``wstrb`` byte by byte, except that
a command register acts only on a write with all four strobes set and answers SLVERR to any
other. Address bits 1:0 are ignored, so an unaligned address reaches the word that contains it.

============ ============== ==== ===================================================
address      name           type description
============ ============== ==== ===================================================
0x000        ID             RO   0x53505452
0x004        BUILD          RO   bit 0 set in Gate-X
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
takes a few cycles in traffic and waits for the end of the sweep after reset. A read-back
fills the table's read-back registers with the entry as stored and sets the parity bit when
its word fails parity. An index at or above the table size is ignored and completes at once,
leaving the read-back registers as they were. Staging registers are zero after reset.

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

INJECT bit t makes the next write of a word of table t store inverted parity, and then
clears. For tables 0 to 2 the bit is taken by the next commit command of that table, and for 3
and 4 by the next exposure-access set or adjust command of that target, when the command is
accepted, even if the command then writes nothing. For 5 it is taken by the next bucket write
of any order, including the rewrite of a corrupt bucket. Every read of a word whose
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

An access is ordered with the orders at the exposure stage. It applies after every order
whose anchor is 28 or more cycles before the command's write handshake (first beat 35 or more
cycles before, for an order without idle cycles) and before every order whose first beat is
accepted after busy is seen clear. Orders in between see it or not.

Control timing
~~~~~~~~~~~~~~

A write to CONTROL, BUSDATE, PRESCALE or SEQ_LAST takes effect in the cycle after its write
handshake. The global kill and the business date are sampled in an order's job cycle
(anchor + 3). A SEQ_LAST write applies to every message whose anchor is at least 2 cycles after
the handshake and is replaced by any of them that passes its sequence check. A message anchored
earlier than that is checked against the old value and is ordered before the write, so the
written value stands. Bytes of a SEQ_LAST write whose strobe is clear keep the value SEQ_LAST
had in the cycle of the write handshake.

Counters
~~~~~~~~

A counter advances when a record of its reason, or a passed order for counter 0, has been
completely accepted at its output port. Counters wrap and are cleared by reset only.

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

Gate-X
------

Gate-X is not built yet. The rules that are already settled are listed here.

* A passed order is stamped with a 14-bit handle in its handle field, and its CRC is patched
  with the CRC's linear map of the input field XOR the stamped field, so the pass is byte
  identical to its input except the handle field and a CRC correct for the new bytes.
* An execution report is 32 bytes: type (0x11 fill, 0x12 partial fill, 0x13 cancel, 0x14
  venue reject), length 32, handle, execution quantity, execution price and a CRC-32 of bytes 0
  to 27 in bytes 28 to 31.
* After a reset the gate knows no open order, while the venue may still report on handles
  issued before it. The global kill therefore stays engaged after reset until software has
  confirmed that every order passed before the reset is closed at the venue and its reports
  have drained; only then may it release the kill.
* A closing report whose instrument read fails parity still reaches the exposure stage, with
  its pricing marked invalid. It releases the whole reservation and frees the handle. A partial
  fill in that case keeps its reservation, and the unbooked fill is counted for software.
