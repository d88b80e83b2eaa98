Risk gate
~~~~~~~~~

``dzh_risk`` is one instance that serves both venues. It takes the decisions of both trigger
units, checks each one against per-instrument limits, per-session rate and window limits and
the kill switches, and passes every decision on in the same lane exactly two cycles later,
either as an accepted order to ``dzh_ord`` or as a reject record to the host. Risk state always
equals applying the accepted orders, host frame reservations and host adjustments one at a time
in trigger order.

Lanes and groups
^^^^^^^^^^^^^^^^

Decisions arrive on ``dec.dec[venue][slot]`` and leave on lane ``venue x 2 + slot`` of
``risk.order`` and ``hostq.reject``. All items that enter the pipeline in one cycle form a
group. A group's orders, reject records and reservation answers appear together in its result
cycle, two cycles after it entered, and a table access that it carried is acknowledged on the
table bus in the cycle after that. The checks read tag, instr, session and side of a decision
from ``dec.copy[venue][slot]``, which must equal the fields of ``dec.dec[venue][slot]``.

Within a group the host slot comes first, then venue 0 slot 0, venue 0 slot 1, venue 1 slot 0
and venue 1 slot 1. Each item sees the effect of every earlier item in its group and of every
item in earlier groups. The host slot carries at most one item per group: a host frame
reservation, a session table write, a session adjustment, or an instrument table access or
adjustment.

Prefetch
^^^^^^^^

``dec.pre[venue]`` names the instrument of a message as soon as the book lookup resolves it.
Risk reads that instrument's state and limit profile and holds them in an entry per message tag
(16 per venue), which follows every later change to the instrument. A decision uses the entry
of its own tag and must come at least 3 cycles after its prefetch. It is rejected with
``REJ_NO_STATE`` when the entry does not hold its instrument, when the prefetch had ``hit``
clear, when it came earlier than 3 cycles after the prefetch, or when the prefetch arrived
before the initial sweep ended. No other condition gives ``REJ_NO_STATE``, and in particular the
load on the state banks never does.

The next prefetch of the same tag replaces the entry, so a decision must come before the
prefetch of the message sixteen places later, and one tag must not be prefetched twice within
three cycles. Tags that advance once per message meet both rules.

Inside ``dzh_t2t`` the decision interface keeps every one of these rules, so ``REJ_NO_STATE``
cannot be produced from the ports and is kept only as a defensive check. The units upstream
guarantee the following.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Guarantee
     - Reason
   * - A decision follows a lookup hit of its own message, names the instrument of that lookup
       and carries the tag of its prefetch.
     - dzh_trig evaluates a rule only for a hit and takes instr from the matching hash slot.
   * - A decision comes at least 3 cycles after its prefetch.
     - The prefetch leaves in cycle K + 3 and the decision in cycle X + 6, with X at or after K
       (cycles as in the rule evaluation part).
   * - The next prefetch of the same tag comes at least 12 cycles after the decision.
     - Tags count message starts, at most one message starts per cycle, and a message has landed
       all its fields by the start of the next one. The message sixteen starts later therefore
       lands its key no earlier than cycle X + 15.
   * - No prefetch has ``hit`` set in the first NUM_INSTR / 4 cycles after ``core_rst``.
     - The book sweeps its buckets invalid for NUM_INSTR / 4 cycles, as long as the risk sweep,
       and looks up no key and serves no table write until its sweep ends.
   * - No decision after ``core_rst`` belongs to a prefetch made before it.
     - Feed, book and trig are reset by the same ``core_rst``.

Under these guarantees the entry of a decision's tag was last written by the decision's own
prefetch, which found the sweep ended and had ``hit`` set, and its fill has completed 3 cycles
later. ``risk_prefetch_prove`` shows that every decision then finds its entry ready, and the
bound checker asserts the same and that no reject carries ``REJ_NO_STATE``.

The limit profile is read once, at prefetch. A write of a limit profile, or a change of an
instrument's profile index, applies to decisions whose prefetch comes after the write is
acknowledged. A decision prefetched earlier may still use the old profile, which it sees whole.

Checks
^^^^^^

A decision is accepted only if every check below passes. When several fail, the first in the
table is reported. Quantities are unsigned, prices and positions are two's complement. The
decision's ``notional`` field holds abs(price) x qty as formed by dzh_trig, and risk uses it as
it arrives without forming the product again.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Order
     - Reason
     - Rejected when
   * - 1
     - ``REJ_GLOBAL_KILL``
     - RISK_CTRL.KILL is set.
   * - 2
     - ``REJ_SESSION_OFF``
     - The session is not enabled, or its number is not below the number of sessions.
   * - 3
     - ``REJ_SESSION_KILL``
     - The session's kill bit is set.
   * - 4
     - ``REJ_SESSION_DOWN``
     - ``risk.sess_tcp[session].down`` is set.
   * - 5
     - ``REJ_LINK``
     - ``risk.port_up`` of the session's order port is clear.
   * - 6
     - ``REJ_NO_STATE``
     - No usable prefetch entry, as above.
   * - 7
     - ``REJ_QTY``
     - qty is zero or greater than MAX_QTY.
   * - 8
     - ``REJ_COLLAR``
     - price < ref - COLLAR or price > ref + COLLAR (exact, without overflow).
   * - 9
     - ``REJ_LONG``
     - A buy with position + qty > MAX_LONG.
   * - 9
     - ``REJ_SHORT``
     - A sell with position - qty < -MAX_SHORT.
   * - 10
     - ``REJ_NOTIONAL``
     - notional + the decision's notional > MAX_NOTIONAL, with the sum exact.
   * - 11
     - ``REJ_TOKENS``
     - The session has no token.
   * - 12
     - ``REJ_WINDOW``
     - snd_nxt - snd_una + pending + ORDER_BYTES > peer_wnd, evaluated exactly (the left side
       can exceed 32 bits).
   * - 13
     - ``REJ_QUEUE``
     - The session's queue room is zero.
   * - 14
     - ``REJ_LOG``
     - The order log room is zero.

An accepted order adds qty to the position (buy) or subtracts it (sell), adds the decision's
notional to the open notional, takes one token, adds ORDER_BYTES to the session's
pending bytes, and takes one place of queue room and one of log room. A rejected decision
changes nothing but the reject counters. The order carries the session's mode as it stands when
the order is accepted, and an order id. Order ids count accepted orders from zero after reset,
in trigger order, modulo 2^32.

MAX_LONG and MAX_SHORT must be below 2^31. A host adjustment must not take a position outside
the 32-bit signed range or a notional outside 0 to 2^64 - 1.

State that ord returns
^^^^^^^^^^^^^^^^^^^^^^

The window check uses ``risk.sess_tcp``, and pending bytes are the bytes of accepted orders and
granted host frames that have not started. ``risk.tx_start[port]`` moves a frame's bytes out of
pending: a hardware order (``host`` clear) releases the session's ORDER_BYTES, and a host frame
releases ``bytes``. The ord unit must advance ``snd_nxt`` over the frame in the cycle after
``tx_start``. An order that ord drops without starting it, and an aborted order, keep their
position, notional and (for a drop) pending bytes until the host releases them with adjustments.
Pending bytes are held in 20 bits, and the host must not release more than is pending.

The table gives, for each input sampled in cycle x, the first result cycle whose items see it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Input in cycle x
     - First result cycle
     - Effect
   * - ``sess_tcp`` snd_una, snd_nxt, peer_wnd
     - x + 5
     - window check
   * - ``tx_start``
     - x + 6
     - pending bytes released
   * - ``sess_tcp`` down, ``port_up``
     - x + 2
     - session down and link checks
   * - ``queue_pop[s]``
     - x + 3
     - one place of queue room returned (at most four)
   * - ``hostq.log_credit``
     - x + 3
     - one place of log room returned (at most LOG_ORDERS)
   * - CSR write of RISK_CTRL
     - x + 2
     - global kill

Queue room starts at 4 for every session and log room at LOG_ORDERS (16) after reset.

Token bucket
^^^^^^^^^^^^

Each session has a token count, a depth, a refill amount and a refill interval I. After the
items of a group, the session's tokens become min(tokens + REFILL, DEPTH) if the group is a
refill group. Refill groups are those with result cycles a + (I + 1) x k for k >= 1, where a is
the result cycle of the last session table write to the session (or the first cycle after
reset). The group of the write itself does not refill.

Host frame reservations
^^^^^^^^^^^^^^^^^^^^^^^

When a session host frame is complete in its buffer, ord asserts ``risk.hostres_req`` for one
cycle and must not assert it again before the answer. The request takes the host slot of a
later group, at the earliest the one entering in the next cycle, so the answer comes three or
more cycles after the request. ``risk.hostres_rsp`` is asserted for one cycle with
``granted``, ``reason``, and the request's ``port`` and ``buffer``. A granted reservation adds
``bytes`` to the session's pending bytes and has ``reason`` REJ_NONE. Kill and enable do not
apply to host frames. A request of a session that is not held is refused, with the first of these
reasons that applies:

#. ``REJ_WRONG_PORT``, the request's ``port`` is not the session's order port, which is line
   port NUM_FEED_PORTS + PORT with PORT from the session's ``TBL_RISK_SESSION`` entry. In the
   small build a session with PORT 1 has no order port, so every request of it gets this reason.
#. ``REJ_SESSION_DOWN``, the session is down,
#. ``REJ_LINK``, the order port is down,
#. ``REJ_WINDOW``, snd_nxt - snd_una + pending + bytes > peer_wnd.

Every refusal, whatever its reason, holds the session and sets its bit of RISK_HOST_HOLD. While
the bit is set, every reservation request of the session is refused with the reason of the refusal
that set the bit, so a later host frame of the session cannot leave ahead of a refused one. A
session held by a REJ_WRONG_PORT refusal therefore refuses its later requests with REJ_WRONG_PORT
even when they name the right port, and a session held for another reason refuses a request for a
wrong port with that other reason. A refused request changes no pending bytes. Decisions of a held
session are checked as usual.

The host releases the session by writing one to its bit of RISK_HOST_RELEASE and then sends the
refused frames again in their order. A release written in cycle x applies to requests answered in
cycle x + 3 or later. A request of the session refused in cycle x + 2 sets the hold again, so that
release has no effect. RISK_REFUSED counts every refused request, REJ_WRONG_PORT included, and
RISK_GRANTED every granted one. Neither kind is counted in the reject counters of a reason or a
session, which count decisions only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Meaning
   * - RISK_HOST_HOLD (read only)
     - Bit s is set while session s is held.
   * - RISK_HOST_RELEASE (write only)
     - Writing one to bit s releases session s. Reads as zero.

Host slot
^^^^^^^^^

The host slot is given, in this order of priority, to an instrument item whose prefetch was
issued three cycles earlier, to a pending host frame reservation, and to a pending session
table write or session adjustment. An instrument item issues its prefetch in a cycle with no
prefetch on its venue, no instrument item already waiting for the slot and the initial sweep
done.

Session table reads and limit table accesses do not use the host slot. A session read returns
the state at the time of the read, and a limit access waits for a cycle in which its venue's
profile memory is not read for a prefetch.

Host adjustments are table writes to ``TBL_RISK_ADJUST``. A table access is acknowledged in the
result cycle of the group that carried it. ``TBL_RISK_INSTR`` reads and writes also pass the host
slot, so a read returns the instrument's state after every earlier item in trigger order.

Collisions
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Both venues decide on one session in one cycle
     - Venue 0's lanes are applied first, and venue 1's see their tokens, pending bytes, queue
       room and log room.
   * - Two decisions of one venue on one instrument in one cycle, or in consecutive cycles
     - The older is applied first and the younger is checked against the position and notional
       after it.
   * - A host item and decisions in one group
     - The host item is applied first, whatever its kind.
   * - A host instrument write or adjustment against a prefetch of the same instrument
     - The prefetch entry follows the write, so the decision sees it if its group is later than
       the host item's group.
   * - A limit profile write against a prefetch that reads the profile
     - The prefetch reads the old or the new profile whole. Which one is free unless the write
       was acknowledged before the prefetch.
   * - A reservation request while an instrument item holds the host slot
     - The reservation waits for the next free group.
   * - ``queue_pop`` or ``log_credit`` while a group finds no room
     - A place returned in cycle x is seen only by groups whose result cycle is x + 3 or later,
       so an earlier group is rejected with ``REJ_QUEUE`` or ``REJ_LOG``.

Tables
^^^^^^

Every entry is little-endian in the 256-bit table word. Unlisted bits are ignored on write and
read as zero. Index bits other than those named below are ignored (bits 15:9 of ``TBL_LIMIT``, bit
15 of ``TBL_RISK_INSTR``, bits 15:3 of ``TBL_RISK_SESSION`` and bits 14:3 of a session
adjustment). An access to a venue, session or instrument that the build does not have is
acknowledged without effect and reads as zero.

``TBL_LIMIT`` (index bit 8 venue, bits 7:0 profile). A profile of zeros rejects every order.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - MAX_LONG
     - Largest long position after a buy.
   * - 63:32
     - MAX_SHORT
     - Largest short position after a sell, as a magnitude.
   * - 95:64
     - MAX_QTY
     - Largest order quantity.
   * - 159:96
     - MAX_NOTIONAL
     - Largest open notional after an order.
   * - 191:160
     - COLLAR
     - Largest distance between price and reference price.

``TBL_RISK_INSTR`` (index bit 14 venue, bits 13:0 instrument). A write replaces the whole entry.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - POSITION
     - Signed position.
   * - 95:32
     - NOTIONAL
     - Open notional, unsigned.
   * - 127:96
     - REF
     - Reference price for the collar, signed.
   * - 135:128
     - PROFILE
     - Limit profile index.

``TBL_RISK_ADJUST`` with index bit 15 clear is an instrument adjustment (index bit 14 venue,
bits 13:0 instrument). It uses the value fields of ``TBL_RISK_INSTR`` and these operation
fields. Reads of this table return zero.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 137:136
     - POS_OP
     - 0 keeps the position, 1 sets it to POSITION, 2 adds POSITION to it.
   * - 139:138
     - NOTIONAL_OP
     - 0 keeps, 1 sets to NOTIONAL, 2 adds NOTIONAL (modulo 2^64).
   * - 140
     - REF_SET
     - Sets the reference price to REF.
   * - 141
     - PROFILE_SET
     - Sets the profile index to PROFILE.

``TBL_RISK_ADJUST`` with index bit 15 set is a session adjustment (index bits 2:0 session).

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - TOKENS
     - New token count.
   * - 16
     - TOKENS_SET
     - Sets the token count to TOKENS.
   * - 51:32
     - RELEASE
     - Bytes subtracted from the session's pending bytes.

``TBL_RISK_SESSION`` (index bits 2:0 session). A write replaces the configuration and the token
count. Pending bytes and queue room are read only.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ENABLE
     - Orders of the session may be accepted.
   * - 1
     - KILL
     - Rejects every order of the session.
   * - 2
     - MODE
     - 0 immediate, 1 abortable, latched into each accepted order.
   * - 4
     - PORT
     - Order port of the session (order port index, not line port).
   * - 27:16
     - ORDER_BYTES
     - TCP payload bytes of one order. It must be changed only while the session is disabled
       and has no pending bytes.
   * - 47:32
     - DEPTH
     - Token bucket depth.
   * - 63:48
     - REFILL
     - Tokens added per refill.
   * - 79:64
     - INTERVAL
     - Refill every INTERVAL + 1 cycles.
   * - 95:80
     - TOKENS
     - Token count.
   * - 115:96
     - PENDING
     - Pending window bytes (read only).
   * - 118:116
     - QUEUE_ROOM
     - Free places in the session's order queue (read only).

Storage
^^^^^^^

The state of each venue's instruments is held in four banks selected by the low two bits of the
instrument index, the same bits that select the book's state banks. Each bank is a pair of
single-port RAMs with the same contents. A prefetch reads the copy with fewer writes waiting
(alternating when they are equal) and is never deferred. Accepted orders and host instrument items
write both copies through a write buffer of eight entries per bank, which merges writes to one
instrument in trigger order and from which a prefetch takes its data when it holds the instrument.
A copy writes its lowest waiting entry in every cycle in which it is not read, and an entry leaves
the buffer once both copies hold it.

The second copy is there because one port cannot serve a read per message and a write per
accepted order at line rate on one bank. Per message a bank sees at most the load of the book bank
with the same index, one read and one write to both copies, and the book holds the feed before
its own two copies fall behind. The write buffer has no other guard. The bound checker asserts
that it never overflows, and the measured worst case is given below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case (``risk_bank_pressure``)
     - Result
   * - 200 frame slots of 1,538 bytes at 25G per venue, 90 messages of 16 bytes each, all on
       instruments of bank 0, every message deciding, both venues at once
     - 36,000 decisions (3,098 of them two in one cycle), 31,722 accepted and 4,278 rejected
       with ``REJ_LOG`` because log room returns one place per cycle, none rejected with
       ``REJ_NO_STATE``. Every result and the final state of all 96 instruments equal the
       reference model. Write buffer peak 3 of 8.

After ``core_rst`` a sweep clears every instrument entry and every limit profile to zero, one
row per bank per cycle, which takes NUM_INSTR / 4 cycles (4,096 in the large build, 512 in the
small). Until it ends RISK_STATUS.INIT_DONE is clear, prefetches are ignored and table requests
wait. Session state and counters are flops and are reset directly.

Counters
^^^^^^^^

Reject counters are exact. The counter of reason r is at 0x1c0 + 4 x r and the counter of session s
at 0x1a0 + 4 x s. Each decision rejected in a result cycle is counted once under its reason and once
under its session (only under its reason when the build has no such session). The host's reject
queue keeps a record only while it has room, and its own lost-record counter covers the rest. A
counter read issued in a result cycle or later includes that cycle's results. Writing
RISK_CLEAR.COUNTERS clears every counter of the block, and RISK_CLEAR reads as zero.

Reset
^^^^^

``core_rst`` returns every session to its reset state (disabled, zero configuration and tokens,
queue room 4, no pending bytes, not held), log room to 16, the order id and every counter to zero
and RISK_CTRL.KILL to clear. While it is asserted no order, reject record, reservation answer or
table acknowledgement is given, and decisions, prefetches, reservation requests and table
requests are ignored. From the first cycle after release, decisions are checked (and rejected
with ``REJ_SESSION_OFF``, as no session is enabled), reservation requests are taken, and a table
request is taken but acknowledged only after the sweep.
