Time and timestamps
~~~~~~~~~~~~~~~~~~~

The time counter holds 64-bit nanoseconds and a 32-bit fraction. Every core clock cycle it
advances by ``INCR_NS`` nanoseconds plus ``INCR_FRAC`` units of 2^-32 ns. The reset values,
3 and 0x1A6031A6, match the nominal 3.1030303 ns period. The time of the current cycle is on
``ts.now`` in every cycle and is what a read of ``TIME_LO`` returns.

A set loads ``LOAD_HI``, ``LOAD_LO`` and ``LOAD_FRAC`` as the time, and an adjust adds
``LOAD_HI``:``LOAD_LO`` as a signed offset in nanoseconds while the fraction runs on. Both take
effect in one cycle, so no read ever sees a partly updated time. A read of ``TIME_LO`` captures
bits 63:32 and the fraction of the same cycle, and the reads of ``TIME_HI`` and ``TIME_FRAC``
that follow return the captured values even when a set or adjust has landed in between.

Time of each cycle
^^^^^^^^^^^^^^^^^^

A register write or a command is said to be in cycle w when its CSR request is on the bus in
cycle w. The written value is held by the register from cycle w+1. With T(c) the time of cycle c
(nanoseconds and fraction):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Time
   * - Normal step
     - T(c+1) = T(c) + increment held in cycle c-1. A write of ``INCR_NS`` or ``INCR_FRAC`` in
       cycle w therefore first changes the step from T(w+2) to T(w+3).
   * - ``CMD.SET`` in cycle w
     - T(w+3) = ``LOAD_HI``:``LOAD_LO`` with fraction ``LOAD_FRAC``, as held in cycle w+1.
   * - ``CMD.ADJUST`` in cycle w
     - T(w+3) = T(w+2) + increment held in cycle w+1 + ``LOAD_HI``:``LOAD_LO`` held in cycle
       w+1, modulo 2^64 ns. The fraction steps normally.
   * - Both bits in one write
     - SET alone.
   * - Reset
     - Let edge R be the first rising edge of core_clk at which core_rst is sampled low. T is
       zero in the cycle before edge R and in the cycle after it, and steps normally from then
       on with the reset increment.

A read of ``TIME_LO`` in cycle r returns T(r) bits 31:0. Requests, commands and frame starts in
the cycle before edge R are taken, and those in earlier cycles of reset are not.

Frame timestamps
^^^^^^^^^^^^^^^^

Stamps are taken per port. Each is held on its output until the next start on that port and is
zero after reset.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Stamp
     - Value
     - Output
   * - RX
     - T(s) + ``RX_CORR`` held in cycle s (sign-extended to 64 bits), where s is the cycle in
       which the line beat with ``start`` is on the line interface, the cycle in which the
       frame's start leaves the RX clock-crossing FIFO (``ts.rx_sof``).
     - ``ts.rx_ts[port]`` from cycle s+2. ``ts.rx_mark[port]`` is high in cycle s+2 only.
   * - TX
     - T(s), where s is the cycle in which dzh_pcs_tx reports the commit of the TX word that
       carries the first bit of the start block (``ts.tx_sof``).
     - ``ts.tx_ts[port]`` from cycle s+1.

The RX stamp is carried with every message and decision of the frame, in the order log and in the
header of a slow-path frame. The TX stamp is written into the order log.
