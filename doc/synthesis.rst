Synthesis and timing
====================

The large build is synthesized with Yosys onto the ASAP7 RVT standard cells and timed with
OpenSTA at the slow corner (SS, 0.63 V, 100 C) against the 3.103 ns period of ``core_clk`` and of
every ``rx_clk``. The result is an estimate before placement. It finds paths with too many logic
levels and stages that are too wide, which are fixed in the RTL. It does not replace the layout
run, which is the only place where setup and hold are signed off.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - What it runs
   * - ``make synth``
     - Every unit instance of the large build, three at a time, then the whole design from the
       same netlists. The report is written to ``build/syn/report.md``.
   * - ``make synth-<unit>``
     - One instance of the unit (for example ``make synth-parse``), with its report in
       ``build/syn/report_<unit>.md``.
   * - ``make pnr``
     - Every block of ``syn/pnr_blocks.txt`` (see Block list), or with ``PNR_UNIT`` one unit
       instance or block by its netlist name without the ``dzh_t2t_`` prefix (for example
       ``PNR_UNIT=u_ts_unit``), through the OpenROAD flow from ``syn/config.mk`` and
       ``syn/constraints.sdc``, with results in ``build/pnr``. ``PNR_BUILD`` selects the build of
       a single run (``large`` by default, or ``small``), ``PNR_TARGET`` a stage of the flow
       (``synth``, ``floorplan``, ``place``, ``cts``, ``route``, ``finish``), ``NUM_CORES`` the
       threads of each run (4 by default), ``PNR_JOBS`` the runs at a time (2) and ``PNR_BLOCKS``
       a subset of the list. It is not part of CI.
   * - ``make pnr-check``
     - Checks that ``syn/pnr_blocks.txt`` covers every unit instance of the large build and
       prints which block takes each instance.
   * - ``make pnr-report``
     - The sign-off table of every run under ``build/pnr`` (``scripts/pnr_report.py``).
   * - ``make gate``
     - Synthesis of the small build with the fast mapping and its gate-level simulations
       (``GATE_ABC=speed`` for the speed script). It is not part of CI.

``make synth`` exits with 0 when every path meets timing, 1 when a path fails or a pointer skew
exceeds its limit (see Clock crossings), and 2 when a run did not complete or a report section is
missing or cannot be parsed. A netlist that is newer than every RTL file and the synthesis script
is timed again without being synthesized again.
``syn/synth.py --build small`` synthesizes the small build into ``build/syn-small``.

``syn/synth.py`` also takes ``--instance <name>`` to synthesize and time named instances alone
(for example ``--instance dzh_t2t_u_ord``), and ``--link`` with ``--unit`` or ``--instance`` to
time the top level with only those instance netlists linked under it. The other instances are
then black boxes, so only paths between the linked instances and the top-level ports are timed.
The report of a partial link is ``build/syn/report_link_<names>.md``. Every timing report lists
the ten worst endpoints over all clocks, and ``timing.rpt`` in the run's folder holds the full
paths.

A partial link also reports the crossings between the linked instances: the worst path for every
ordered pair of instances, and for every round trip that leaves an instance, passes through
another and comes back. The full paths are in ``crossings.rpt`` of the link's folder
(``build/syn/link_<names>``). Each crossing is searched through the input pins of the receiving
instance whose nets the sending instance drives. A wire that leaves one instance and enters
another crosses both boundary pins in one timing edge, and OpenSTA matches one ``-through`` list
per edge, so a search through the output pins of one instance and then the input pins of the
next finds no path.

Flow
----

The whole design is elaborated once by ``read_slang`` with ``SYNTHESIS`` defined, so every
``dzh_ram_sp`` over 4,096 bits becomes fakeram macros. The macros are black boxes whose timing
comes from their Liberty files in the platform. Each unit instance (for example
``g_port[5].u_pcs_rx``) is then synthesized as its own flat netlist, and the top level keeps the
instances as black boxes, so the instances can run in parallel and the whole design is the
top-level netlist with all instance netlists linked under it.

Synthesis follows the OpenROAD flow for ASAP7. Coarse synthesis runs without ABC, flip-flops are
mapped from the SEQ library, and the ABC speed script maps the logic against the clock period
with ``BUFx2`` as driver and the flow's default load. Cells with ``x1p`` or ``xp`` drive
strengths, scan flip-flops and clock gates are not used.

Each instance is timed alone, with the constraints of the layout run applied to its own ports.
The whole design is timed with the same constraints on the top-level ports.

A link reads each instance netlist from a copy without tie cells (``netlist_link.v`` in the
instance's folder). An instance ties every bit of the shared buses that belongs to another unit
(CSR read data, table responses, decisions, host queues) to the net of its one tie cell, and
OpenSTA merges the nets of an ``assign``. In a link the tie nets of two instances therefore join
those buses into nets with thousands of drivers, and the first search of such a link did not
finish. A constant starts no path, so leaving these bits undriven loses no path.

.. list-table:: Constraints
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Clocks
     - ``core_clk`` and each ``rx_clk[p]`` at 3,103 ps. Each receive clock is recovered from its
       own line and is within 100 ppm of the core clock, with no phase relation to it.
   * - Crossings
     - Every path from ``rx_clk[p]`` to ``core_clk`` and from ``core_clk`` to ``rx_clk[p]``: at
       most 3,103 ps of data path delay, clock latency not counted
       (``set_max_delay -ignore_clock_latency``). No hold requirement (a minimum delay of
       -3,103 ps).
   * - Gray pointers
     - The paths from the FIFO pointers into the first stage of their synchronizers
       (``u_fifo.u_sync_write`` and ``u_fifo.u_sync_read``): at most 1,551.5 ps of data path delay.
   * - Input delay
     - 620.6 ps maximum, 50 ps minimum. ``rx_word`` and ``rx_rst`` of a port are relative to
       its ``rx_clk``, all other inputs to ``core_clk``.
   * - Output delay
     - 620.6 ps maximum, 50 ps minimum, relative to ``core_clk``.
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` on every input, 3.898 fF on every output.

Clock crossings
~~~~~~~~~~~~~~~

Every clock crossing is inside dzh_pcs_rx. The Gray-coded FIFO pointers, the restart handshake,
the link state and the configuration registers cross through ``dzh_sync_bits``. The FIFO storage
does not. Its eight entries are written on ``rx_clk`` and read on ``core_clk`` through the read
multiplexer and the merge logic of dzh_pcs_rx_read into the beat, event and counter registers. An
entry is written at the same ``rx_clk`` edge as the write pointer that shows it, and the reader
uses it only after that pointer has passed two synchronizer stages. The entry is therefore read
correctly if its data reaches the core registers within one core period, and the RX latency of the
interface specification relies on the same bound.

The constraints hold every path between ``core_clk`` and each ``rx_clk`` to one core period of
data path delay. Clock latency is left out, because it means nothing between clocks with no fixed
phase. A Gray pointer is read correctly only while all its bits reach the synchronizer within one
destination period of each other. OpenSTA has no bus skew check, so the paths into the first
synchronizer stage of each pointer are held to half a period, which leaves the other half for the
clock skew and the setup of the synchronizer. There is no hold check between the domains. The
minimum delay of -3,103 ps asks for nothing, but unlike a false path it keeps the paths in the
minimum search that measures the skew.

Every timing report gives, for each receive clock and each way, the worst slack over all crossing
paths and over the data paths, which are those that do not end at a pointer synchronizer. It also
gives the pointer skew, the latest arrival at the first synchronizer stage less the earliest, over
the four bits of one pointer. Before placement the clocks are ideal. In the layout the arrivals
include the launch clock tree, and the skew adds the spread of the capture clock's latency over
all its flops (``report_clock_latency``), which bounds the clock skew between the synchronizer
flops. The skew limit is half the capture period. The synchronizer flops are found by the names of the nets they drive
(``u_fifo.u_sync_write.stage[0]`` to ``stage[3]``, and the same in ``u_sync_read``). ``make
synth`` and ``make pnr-report`` fail on a report that lacks any of these figures for a receive
clock that has paths.

Limits of the estimate
----------------------

The estimate leaves out everything that placement and routing add:

* There are no wire parasitics. Delays come from cell pin loads only, so long or high-fanout nets
  look faster than they will be.
* Clocks are ideal, with no skew or insertion delay.
* Paths from ``core_rst`` and ``rx_rst`` are not timed, because reset nets are not buffered
  before placement. The layout run times them.
* Hold is not checked.
* A unit timed alone sees its neighbours only as input and output delays. Paths that cross units
  are timed only in a link.

Results
-------

Each row gives one instance of the unit on the large build, synthesized and timed alone. The
command and RTL of every row are given below the table. Slack is in ps against the 3,103 ps
period, and levels count the cells between the launch and capture points of the worst path.

.. list-table:: Large build, slow corner, before placement
   :header-rows: 1
   :widths: 12 12 10 12 10 8 36

   * - Unit
     - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Slack (ps)
     - Levels
     - Worst path
   * - dzh_pcs_rx
     - ``g_port[0]``
     - 55,811
     - 6,974
     - 1,323.5
     - 38
     - ``u_fault.gap`` to ``u_fault.run``, on ``rx_clk``
   * - dzh_mac_rx
     - ``g_port[0]``
     - 11,815
     - 1,604
     - 1,579.6
     - 18
     - ``line.beat`` input to ``crc_partial``
   * - dzh_parse
     - ``g_port[0]``
     - 24,739
     - 3,135
     - 777.3
     - 37
     - ``frame.beat`` input to ``fields``
   * - dzh_feed
     - ``g_venue[0]``
     - 159,180
     - 62,903
     - 504.6
     - 36
     - ``line_a.payload`` input to the record RAM address of ``u_line_b``
   * - dzh_book
     - ``g_venue[0]``
     - 75,935
     - 358,485
     - 1,278.9
     - 24
     - ``msg.msg`` input to ``g_bank[3].u_bank.entry_row``
   * - dzh_trig
     - ``g_venue[0]``
     - 65,898
     - 32,978
     - 1,294.6
     - 28
     - ``book.state`` input to ``u_eval.record``
   * - dzh_risk
     - ``u_risk_unit``
     - 334,495
     - 475,845
     - 359.4
     - 47
     - ``dec.copy`` input to ``u_check.item_s1``
   * - dzh_ord
     - ``u_ord``
     - 531,084
     - 73,682
     - 409.7
     - 32
     - ``risk.order`` input to ``risk.tx_start`` output
   * - dzh_pcs_tx
     - ``g_port[0]``
     - 39,328
     - 5,494
     - 1,429.4
     - 21
     - ``tx.abort_req`` input to ``g_fec.u_fec.hold``
   * - dzh_host
     - ``u_host``
     - 152,828
     - 31,770
     - 1,957.0
     - 22
     - ``u_slow.g_port[1].u_port.in_settle`` to ``frames``
   * - dzh_ts
     - ``u_ts_unit``
     - 7,459
     - 1,071
     - 1,957.4
     - 10
     - ``csr.req`` input to ``load_lo``

Area includes the fakeram macros at their Liberty area.

The dzh_mac_rx, dzh_ord and dzh_host rows were measured by ``make synth-<unit>`` after the cancel
and settle path of the RS-FEC ports was added (waiting verdicts, settle events and the release on
FEC feed ports). They took the units from 10,693 cells and 1,563.0 ps, 397,441 cells and 578.3 ps,
and 139,498 cells and 1,934.2 ps to the figures above, and the dzh_host run took 20 minutes on a
loaded machine. dzh_ord grew by a fifth, mostly from the 16-bit range check of the settle on each
of the 256 verdict table entries, the settle check on every pending order and the queue of waiting
order port segments. The dzh_ord row was measured again after the resend of orders aborted for
a pending verdict was added, which took the unit from 478,001 cells and 404.1 ps to 500,732 cells
and 324.8 ps (64 minutes beside a CI run and a layout), and again after the log hold of each order
port grew to LOG_ORDERS entries and no start waited for it any more, which gave the figures above
(26 minutes beside a layout). The larger hold accounts for most of the 30,352 added cells. The
worst path still runs from ``risk.order`` to ``risk.tx_start``, over 32 levels in place of 34,
now that the start choice does not take in the hold count. dzh_feed was not synthesized again after that change, so its row predates
the settle slots of dzh_feed.

The dzh_pcs_tx row was measured by ``make synth-pcs_tx`` after the RS-FEC transmit path was added,
which took the unit from 17,042 cells and 1,721.9 ps to the figures above. The dzh_pcs_rx row was
measured by ``make synth-pcs_rx`` on the current RTL with the crossing constraints (9.1 minutes
including the elaboration of the whole design, peak 0.95 GB in its largest process), and its
crossings are given below. The RS-FEC receive path, with dzh_fec_rx and its decoder, had taken the
unit from 21,368 cells and 1,604.5 ps to 53,677 cells and 1,459.4 ps. The decoder alone, synthesized
with the same script and timed with ``syn/sta.tcl``, has 16,633 cells and 2,153.3 ps of slack over
18 levels, from the Chien search's root flags to the root positions. The rows of dzh_mac_rx,
dzh_parse, dzh_book and dzh_ts were measured on the RTL of release 1.0 by
``make synth-<unit>``, run one at a time on four shared cores. The book run took 5.6 minutes with a peak of 0.66 GB, including the
elaboration of the whole design that the later runs reused. The host run took 6.1 minutes with a
peak of 0.77 GB, the dzh_ts run 22 s with 0.50 GB and the dzh_mac_rx run 63 s with 0.52 GB.
The release 1.0 runs of dzh_pcs_rx, dzh_parse and dzh_pcs_tx took 110 s, 217 s and 139 s, each
with a peak of about 0.5 GB in its largest process, and gave the same figures as the synthesis runs made for their
layouts (see Layout). The peaks of the first four runs are summed over the processes of a run.
The dzh_feed row was measured by ``make synth-feed`` on the unit sources of release 1.0, after the
line's take became one bit wide with the read position worked out ahead of it. Before the cancel path, the release rule for FEC order ports had taken ``make synth-ord`` from
391,508 cells and 592.5 ps to 397,441 cells and 578.3 ps over 29 levels on the same ``risk.order``
to ``risk.tx_start`` path.

The table gives the crossings of dzh_pcs_rx of port 0 in both builds, from ``make synth-pcs_rx``
and from ``syn/synth.py --build small --instance dzh_t2t_g_port_0_u_pcs_rx`` (9,224 cells, 78 s with the elaboration of the small build).
The limit is 1,551.5 ps of data path delay into a pointer synchronizer and 3,103 ps on every other
crossing path, so the worst path over all crossings is a pointer path in both builds. The worst data
path runs from a FIFO entry through the take decision of dzh_pcs_rx_read to the counter of the
published read pointer. Every crossing keeps the 300 ps margin. The pointer skew is 16.8 ps for the
write pointer and 17.0 ps for the read pointer in both builds, against the 1,551.5 ps limit. In the
small build the pointer path is also the worst path of the unit, with 1,397.7 ps, where the worst
path was 1,467.1 ps over 32 levels, from ``u_sync_config.stage`` to ``u_fault.fault``, while the
crossings were not timed.

.. list-table:: Clock crossings of dzh_pcs_rx, slow corner, before placement
   :header-rows: 1
   :widths: 10 20 9 10 8 43

   * - Build
     - Crossing
     - Paths
     - Slack (ps)
     - Levels
     - Worst path
   * - Large
     - ``rx_clk`` to ``core_clk``
     - All
     - 1,397.8
     - 1
     - ``u_fifo.u_sync_write.d[3]`` to ``u_fifo.u_sync_write.stage[3]``
   * - Large
     - ``rx_clk`` to ``core_clk``
     - Data
     - 1,722.5
     - 29
     - ``u_fifo.storage[1][570]`` to ``u_fifo.read_gray_bin[2]``
   * - Large
     - ``core_clk`` to ``rx_clk``
     - All
     - 1,397.7
     - 1
     - ``read_gray[3]`` to ``u_fifo.u_sync_read.stage[3]``
   * - Large
     - ``core_clk`` to ``rx_clk``
     - Data
     - 2,952.2
     - 1
     - ``u_fifo.read_active`` to ``u_fifo.u_sync_read.stage[4]``
   * - Small
     - ``rx_clk`` to ``core_clk``
     - All
     - 1,397.8
     - 1
     - ``u_fifo.u_sync_write.d[3]`` to ``u_fifo.u_sync_write.stage[3]``
   * - Small
     - ``rx_clk`` to ``core_clk``
     - Data
     - 2,095.1
     - 22
     - ``u_fifo.storage[0][100]`` to ``u_fifo.read_gray_bin[2]``
   * - Small
     - ``core_clk`` to ``rx_clk``
     - All
     - 1,397.7
     - 1
     - ``read_gray[3]`` to ``u_fifo.u_sync_read.stage[3]``
   * - Small
     - ``core_clk`` to ``rx_clk``
     - Data
     - 2,952.1
     - 1
     - ``u_fifo.read_active`` to ``u_fifo.u_sync_read.stage[4]``

dzh_ord keeps a combinational path of 33 levels from its ``risk`` inputs back to
``risk.tx_start``. Its loop through dzh_risk is timed whole in the links under Whole design.

dzh_trig registers the decision fields that fan out across the risk checks in 12 copies, and the
``keep`` attribute on the copy flops stops synthesis from merging them. The netlist of ``make
synth-trig`` has 528 copy flops per venue. dzh_risk_instr selects each 16 bits of a slot's
instrument view with its own copy of the tag, and dzh_risk_check reads the instrument, the session
and each use of the side from separate copies, so no copy bit drives more than one 16-bit
multiplexer or one 36-bit operand. The compare of a decision's instrument with the host item
selects between position sums formed with and without the host term, so that it does not sit
ahead of two adders.

On this RTL ``make synth-risk`` gives 334,495 cells and meets the clock by 359.4 ps over 47
levels, from a copy of the tag to the position limit of slot 1 in ``u_check.item_s1``. ABC still
buffers that tag bit, which selects 16 bits of ``max_long``, as a chain of 12 ``BUFx2`` cells
(710 ps). The run took 51.4 minutes with a peak of 1.38 GB. Before the change the same command
gave 334,940 cells and 69.3 ps over 45 levels, of which 1,982 ps was a chain of 34 ``BUFx2`` cells
on the tag copy that selected ``max_long`` and ``max_short``. With the copies but before the sums
were formed both ways, it gave 335,136 cells and 299.9 ps over 50 levels, from an instrument copy
through the host compare and two adders. The dzh_trig row was measured by ``make synth-trig`` on
the same RTL in 5.9 minutes with a peak of 0.56 GB. The link of dzh_trig, dzh_risk and dzh_ord
under Whole design has not been run on this RTL.

Where the cells go was measured once by a hierarchical Yosys run without ABC, with the other
units as black boxes, which no make target runs. Its counts are generic Yosys gates, not ASAP7
cells. dzh_risk held 300,831 gates: dzh_risk_check 90,335, dzh_risk_session 56,509, each of the
two dzh_risk_instr 32,187 and each of the eight banks about 9,680. dzh_ord held 338,620 gates:
each order port 42,655, each feed port 11,200, the twelve host buffer arrays 50,172, the eight
session queues 43,592, dzh_ord_sess 21,405, dzh_ord_tmpl 19,905, dzh_ord_log 12,526, dzh_ord_txi
8,313 and dzh_ord_verdict 6,695. Feed ports now send raw frames only, which brings each feed port
to 1,928 gates and dzh_ord to 297,946. Every remaining array of the two units is under the
4,096-bit macro threshold or is read in the cycle it is addressed, so none moved into a RAM
wrapper. That run was of the RTL with the host buffers in flops, which have since been merged
into one RAM (see Host TX buffers).

Whole design
~~~~~~~~~~~~

``make synth`` has been run on the RTL of commit 9004040 for the whole large build as
``syn/synth.py --jobs 2``, the command of ``make synth`` with two jobs, pinned to two cores. It
elaborated the design, synthesized the 34 unit instances two at a time, timed each of them alone,
and then timed the top level with every instance netlist linked under it, 2,455,049 cells and
macros in 1,600,107 um\ :sup:`2`. Every instance has its own ``PORT`` or ``VENUE``, so no two
instances share a netlist. The timing of the whole design also searches the crossings of every
ordered pair of instances and every round trip, in the same way as a partial link (see Running),
and ``build/syn/report.md`` gives the worst crossing of each ordered pair of units as well as of
each pair of instances.

Every instance keeps the 300 ps margin when timed alone, the whole design meets the clock by
559.3 ps, and no crossing has less than 949.2 ps of slack. The run exited with 0 and reported no
failing path. It predates the clock crossing constraints, so no path between ``core_clk`` and a
receive clock was timed in it.

.. list-table:: Instances timed alone in the whole run, large build, slow corner, before placement
   :header-rows: 1
   :widths: 11 11 9 8 7 36 18

   * - Unit
     - Worst instance
     - Cells
     - Slack (ps)
     - Levels
     - Worst path
     - Other instances (ps)
   * - dzh_pcs_rx
     - ``g_port[5]``
     - 55,035
     - 1,389.1
     - 34
     - ``rx_rate_25g`` to ``u_fifo.u_sync_write.d``
     - 1,481.7 to 1,540.0
   * - dzh_mac_rx
     - ``g_port[2]``
     - 11,210
     - 1,557.8
     - 21
     - ``line.beat`` input to ``crc_partial``
     - 1,579.6 to 1,627.2
   * - dzh_parse
     - ``g_port[0]``
     - 24,690
     - 666.1
     - 37
     - ``frame.beat`` input to ``fields``
     - 723.0 to 898.8
   * - dzh_feed
     - ``g_venue[1]``
     - 211,627
     - 573.4
     - 37
     - ``line_b.payload`` input to ``u_line_b.u_settle.record_cancel``
     - 659.7
   * - dzh_book
     - ``g_venue[0]``
     - 78,716
     - 1,335.3
     - 25
     - ``msg.msg`` input to ``g_bank[2].u_bank.entry_data``
     - 1,391.6
   * - dzh_trig
     - ``g_venue[1]``
     - 64,504
     - 1,153.2
     - 39
     - ``u_eval.select_value`` to ``dec.copy``
     - 1,211.0
   * - dzh_risk
     - ``u_risk_unit``
     - 335,556
     - 426.7
     - 43
     - ``dec.copy`` input to ``u_check.item_s1``
     -
   * - dzh_ord
     - ``u_ord``
     - 478,244
     - 466.8
     - 33
     - ``risk.order`` input to ``risk.tx_start`` output
     -
   * - dzh_pcs_tx
     - ``g_port[4]``
     - 39,701
     - 1,419.9
     - 21
     - ``tx.abort_req`` input to ``g_fec.u_fec.hold``
     - 1,422.0 to 1,464.6
   * - dzh_host
     - ``u_host``
     - 152,828
     - 1,957.0
     - 22
     - ``u_slow.g_port[1].u_port.in_settle`` to ``frames``
     -
   * - dzh_ts
     - ``u_ts_unit``
     - 7,459
     - 1,957.4
     - 10
     - ``csr.req`` input to ``load_lo``
     -

Several figures differ from the unit table under Results, whose rows are of ``g_port[0]`` and
``g_venue[0]``. The dzh_feed row there predates the settle slots of dzh_feed, the dzh_pcs_rx row
is of later RTL and of the crossing constraints, and the dzh_parse row is of release 1.0. In this
run the dzh_feed of venue 0 has 211,018 cells and 659.7 ps in place of 159,180 cells and 504.6 ps,
the dzh_pcs_rx of port 0 55,697 cells and 1,540.0 ps in place of 55,811 cells and 1,323.5 ps, and
the dzh_parse of
port 0 24,690 cells and 666.1 ps in place of 24,739 cells and 777.3 ps. dzh_risk has 335,556 cells
and 426.7 ps in place of 334,495 cells and 359.4 ps, and dzh_ord 478,244 cells and 466.8 ps in
place of 478,001 cells and 404.1 ps, although neither unit's own sources have changed since. The
dzh_risk row predates the codeword marks and settle events of the shared packages and interfaces,
and since the dzh_ord row only dzh_pcs_tx has changed, so the mapping of both again depends on the
rest of the elaborated design (see Earlier links). The dzh_mac_rx of port 0 gives its row exactly
(11,815 cells, 1,579.6 ps). The parsers of ports 4 and 5 have 16,350 and 17,118 cells, against
24,606 to 24,982 for ports 0 to 3.

In the whole design the worst path is inside dzh_risk, from ``u_check.host_s1[277]`` to
``u_check.pending_now[159]`` over 52 levels, with 559.3 ps of slack. The ten worst endpoints are
all ``u_check.pending_now`` and ``commit`` bits of dzh_risk (559.3 to 614.3 ps), launched from
``u_check.host_s1`` or from ``g_venue[1].u_instr.g_limit_late[1].index_q``. The worst path of
each receive clock is the one that its dzh_pcs_rx instance gives alone, 1,389.1 ps on
``rx_clk[5]`` and 1,481.7 ps or more on the others. No path has negative slack.

dzh_risk keeps the 300 ps margin in this run. Timed alone it meets the clock by 426.7 ps, 126.7 ps
above the margin, on the path from the ``dec.copy`` input. In the whole design that path starts at
the ``dec.copy`` flop of dzh_trig in place of the 620.6 ps input delay and has 949.2 ps of slack,
and between its own flops dzh_risk meets the clock by 559.3 ps, 259.3 ps above the margin.

Each crossing below is the worst over the pairs of instances of the two units that have a path. A
crossing is named by the input pins of the receiving instance whose nets the sending instance
drives, so ``dzh_ord to dzh_host`` also takes in the paths that start in dzh_host and pass through
dzh_ord.

.. list-table:: Crossings of the whole large build, slow corner, before placement
   :header-rows: 1
   :widths: 22 8 9 7 54

   * - Crossing
     - Instance pairs
     - Slack (ps)
     - Levels
     - Worst path
   * - dzh_trig to dzh_risk
     - 2
     - 949.2
     - 43
     - ``g_venue[1].u_trig/dec.copy[434]`` to ``u_risk_unit/u_check.item_s1[1][775]``
   * - dzh_book to dzh_trig
     - 2
     - 962.1
     - 49
     - ``g_venue[1].u_book_unit/g_bank[2].u_bank.pending[0]`` to ``g_venue[1].u_trig/u_eval.record[308]``
   * - dzh_parse to dzh_ord
     - 6
     - 1,061.5
     - 44
     - ``g_port[1].u_parser/parse.frame_end[33]`` to ``u_ord/u_verdict.due[91]``
   * - dzh_parse to dzh_feed
     - 4
     - 1,094.9
     - 37
     - ``g_port[3].u_parser/parse.payload[161]`` to ``g_venue[1].u_feed/u_line_b.u_settle.record_cancel[125]``
   * - dzh_ord to dzh_risk
     - 1
     - 1,144.5
     - 41
     - a flop in ``u_ord`` to ``u_risk_unit/u_check.u_session.start_q1[29]``
   * - dzh_risk to dzh_ord
     - 1
     - 1,163.1
     - 44
     - ``u_risk_unit/risk.hostres_rsp[10]`` to ``u_ord/u_host_store.stage_beats[8]``
   * - dzh_mac_rx to dzh_parse
     - 6
     - 1,179.9
     - 37
     - ``g_port[0].u_mac_rx/frame.beat[158]`` to ``g_port[0].u_parser/fields[9]``
   * - dzh_mac_rx to dzh_ord
     - 4
     - 1,181.5
     - 41
     - ``g_port[1].u_mac_rx/frame.beat[147]`` to ``u_ord/u_verdict.due[91]``
   * - dzh_risk to dzh_ord to dzh_risk
     - 1
     - 1,585.1
     - 33
     - ``u_risk_unit/hostq.reject[1008]`` to ``u_risk_unit/u_check.u_session.start_q1[27]``
   * - dzh_host to dzh_ord
     - 1
     - 1,636.1
     - 32
     - ``u_host/u_txi.read_ptr`` to ``u_ord/txi_discards[31]``
   * - dzh_feed to dzh_book
     - 2
     - 1,845.7
     - 25
     - ``g_venue[0].u_feed/msg.msg[685]`` to ``g_venue[0].u_book_unit/g_bank[2].u_bank.entry_data[722]``
   * - dzh_book to dzh_feed
     - 2
     - 1,920.2
     - 22
     - ``g_venue[1].u_book_unit/msg.stall`` to ``g_venue[1].u_feed/u_walk.owed_first[1][856]``
   * - dzh_ord to dzh_pcs_tx
     - 6
     - 1,948.8
     - 22
     - ``u_ord/tx.abort_req[1]`` to ``g_port[4].u_pcs_tx/g_fec.u_fec.hold[244]``
   * - dzh_pcs_rx to dzh_pcs_tx
     - 6
     - 1,970.8
     - 20
     - ``g_port[4].u_pcs_rx/line.link[3]`` to ``g_port[4].u_pcs_tx/g_fec.u_fec.hold[168]``
   * - dzh_pcs_tx to dzh_ord
     - 6
     - 2,001.9
     - 21
     - ``g_port[2].u_pcs_tx/gbx_end_aborted`` to ``u_ord/aborts[95]``
   * - dzh_pcs_rx to dzh_mac_rx
     - 6
     - 2,081.5
     - 17
     - ``g_port[0].u_pcs_rx/u_read.beat_valid`` to ``g_port[0].u_mac_rx/close_tags[1]``
   * - dzh_host to dzh_feed
     - 2
     - 2,146.4
     - 16
     - ``u_host/u_axil.request[49]`` to ``g_venue[1].u_feed/events[506]``
   * - dzh_host to dzh_pcs_rx
     - 6
     - 2,206.3
     - 12
     - ``u_host/u_axil.request[49]`` to ``g_port[3].u_pcs_rx/ser_window[0]``
   * - dzh_host to dzh_ts
     - 1
     - 2,227.1
     - 12
     - ``u_host/u_axil.request[49]`` to ``u_ts_unit/load_hi[1]``
   * - dzh_host to dzh_pcs_tx
     - 6
     - 2,400.5
     - 9
     - ``u_host/u_axil.request[49]`` to ``g_port[0].u_pcs_tx/g_fec.spacing_written[6]``
   * - dzh_host to dzh_ord to dzh_host
     - 1
     - 2,405.1
     - 16
     - ``u_host/u_txi.read_ptr`` to ``u_host/u_txi.count[0]``
   * - dzh_ord to dzh_host
     - 1
     - 2,405.1
     - 16
     - ``u_host/u_txi.read_ptr`` to ``u_host/u_txi.count[0]``
   * - dzh_host to dzh_mac_rx
     - 6
     - 2,430.3
     - 9
     - ``u_host/u_axil.request[49]`` to ``g_port[1].u_mac_rx/max_len[11]``
   * - dzh_feed to dzh_trig
     - 2
     - 2,437.8
     - 14
     - ``g_venue[1].u_feed/msg.msg[678]`` to ``g_venue[1].u_trig/snap[209]``
   * - dzh_host to dzh_parse
     - 6
     - 2,455.2
     - 12
     - ``u_host/u_tbl.request`` to ``g_port[2].u_parser/u_filter.g_entries.entries[15][48]``
   * - dzh_host to dzh_risk
     - 1
     - 2,462.8
     - 9
     - ``u_host/u_axil.request[49]`` to ``u_risk_unit/kill``
   * - dzh_parse to dzh_host
     - 6
     - 2,520.7
     - 11
     - ``g_port[2].u_parser/tbl.rsp[3083]`` to ``u_host/tbl.req[54]``
   * - dzh_feed to dzh_host
     - 2
     - 2,527.9
     - 11
     - ``g_venue[1].u_feed/tbl.rsp[1798]`` to ``u_host/tbl.req[54]``
   * - dzh_book to dzh_host
     - 2
     - 2,530.3
     - 11
     - ``g_venue[0].u_book_unit/tbl.rsp[1541]`` to ``u_host/tbl.req[54]``
   * - dzh_trig to dzh_host
     - 2
     - 2,534.1
     - 11
     - ``g_venue[0].u_trig/tbl.rsp[1027]`` to ``u_host/tbl.req[54]``
   * - dzh_risk to dzh_host
     - 1
     - 2,558.3
     - 11
     - ``u_risk_unit/tbl.rsp[513]`` to ``u_host/tbl.req[54]``
   * - dzh_host to dzh_book
     - 2
     - 2,568.3
     - 9
     - ``u_host/u_tbl.request`` to ``g_venue[1].u_book_unit/host_entry[10]``
   * - dzh_host to dzh_trig
     - 2
     - 2,612.6
     - 9
     - ``u_host/u_tbl.request`` to ``g_venue[1].u_trig/host_wdata[68]``
   * - dzh_pcs_tx to dzh_ts
     - 6
     - 2,714.1
     - 7
     - ``g_port[5].u_pcs_tx/gbx_start_commit`` to ``u_ts_unit/ts.tx_ts[383]``
   * - dzh_pcs_tx to dzh_host
     - 6
     - 2,720.7
     - 5
     - ``g_port[1].u_pcs_tx/csr.rdata[417]`` to ``u_host/s_axil_rdata[1]``
   * - dzh_ts to dzh_feed
     - 2
     - 2,776.4
     - 7
     - ``u_ts_unit/ts.rx_ts[128]`` to ``g_venue[1].u_feed/entry[6]``
   * - dzh_mac_rx to dzh_host
     - 6
     - 2,777.3
     - 4
     - ``g_port[0].u_mac_rx/csr.rdata[833]`` to ``u_host/s_axil_rdata[1]``
   * - dzh_ts to dzh_host
     - 1
     - 2,785.4
     - 5
     - ``u_ts_unit/ts.rx_mark[0]`` to ``u_host/u_slow.g_port[0].u_port.stamps[1][54]``
   * - dzh_pcs_rx to dzh_host
     - 6
     - 2,796.1
     - 4
     - ``g_port[2].u_pcs_rx/csr.rdata[961]`` to ``u_host/s_axil_rdata[1]``
   * - dzh_ts to dzh_ord
     - 1
     - 2,946.2
     - 1
     - ``u_ts_unit/ts.tx_ts[260]`` to ``u_ord/g_port[4].u_port.hold[2][4]``

Two round trips have a path. The loop of dzh_risk through dzh_ord takes in every path from
``risk.order`` through dzh_ord to ``risk.tx_start`` and meets the clock by 1,585.1 ps. Its worst
path starts at the flop of ``risk.order[687]``, which also drives ``hostq.reject[1008]``, the name
under which the report lists it. The loop of dzh_host through dzh_ord, from ``u_txi.read_ptr`` to
``u_txi.count``, meets it by 2,405.1 ps.

The search finds no crossing from dzh_pcs_rx to dzh_ts, because the top level forms each
``rx_sof`` tap of dzh_ts from two bits of the line beat with an ``AND2x4`` cell, the only six
cells of the top-level netlist, so no net driven by dzh_pcs_rx reaches dzh_ts directly. These
paths are covered by the timing of the whole design. A search through the output of each of
the six cells, run with OpenSTA on the same netlists and constraints outside ``make synth``,
gave 2,878.9 to 2,890.7 ps over 3 levels, the worst from a flop of ``g_port[3].u_pcs_rx``.

The run was started once, stopped after 17 minutes to add the crossing search to the timing of
the whole design, and started again with the same command. The second start reused the top-level,
dzh_host and dzh_ts netlists of the first, whose sources had not changed, and synthesized the other
31 instances. The second start took 1 hour 54 minutes (10,120 s of CPU time), and the whole run
2 hours 11 minutes from the first start. The stop discarded 14 minutes of the dzh_ord run and
6 minutes of the dzh_risk run. For about the first hour a mutation run pinned to the same
two cores took about half of each. While dzh_risk and dzh_ord were mapped together, the run held
4,560 MB over all its processes, sampled every 15 s. The peak of the run, 6,989 MB, was the
OpenSTA process that timed the whole design.

.. list-table:: Run time of the whole run, two shared cores
   :header-rows: 1
   :widths: 34 36 30

   * - Step
     - Wall time of each instance
     - Peak memory of Yosys (MB)
   * - Elaboration of the top level
     - 46 s
     - 828
   * - dzh_risk
     - 2,974 s
     - 1,365
   * - dzh_ord
     - 2,787 s
     - 2,405
   * - dzh_feed, two instances
     - 994 and 1,259 s
     - 1,064
   * - dzh_host
     - 541 s, then 54 s of timing in the second start
     - 930
   * - dzh_book, two instances
     - 306 and 549 s
     - 853
   * - dzh_pcs_rx, six instances
     - 186 to 208 s
     - 946
   * - dzh_pcs_tx, six instances
     - 173 to 189 s
     - 871
   * - dzh_trig, two instances
     - 166 and 178 s
     - 887
   * - dzh_parse, six instances
     - 122 to 147 s
     - 836
   * - dzh_ts
     - 102 s, then 4 s of timing in the second start
     - 828
   * - dzh_mac_rx, six instances
     - 68 to 77 s
     - 828
   * - Timing of the whole design with the crossings
     - 377 s
     - 6,989 in OpenSTA

The time of an instance covers its synthesis and its timing alone. The Yosys peaks leave out the
ABC process, which held up to 640 MB.

Earlier links
^^^^^^^^^^^^^

Before the whole run the crossings were timed by partial links. On the RTL before the decision
fields of dzh_trig were copied, ``syn/synth.py --link --jobs 2 --instance
dzh_t2t_g_venue_0_u_trig --instance dzh_t2t_u_risk_unit --instance dzh_t2t_u_ord`` linked
dzh_trig of venue 0, dzh_risk and dzh_ord (791,597 cells) in 45.8 minutes with a peak of 3.5 GB.
It gave 592.2 ps from dzh_trig to dzh_risk, 1,697.7 ps for the loop of dzh_risk through dzh_ord
and 507.0 ps for its worst path, inside dzh_risk. Its dzh_ord netlist included the ACK fix of
dzh_ord_sess, which applies an exchange ACK whose verdict comes with or one cycle ahead of its TCP
fields. dzh_risk came out
of that link with 69.3 ps alone, 85 ps less than the ``make synth-risk`` run before it on the same
dzh_risk sources, so the mapping of dzh_risk depends on the rest of the design read in the same
elaboration. A link of the small build's dzh_trig, dzh_risk, dzh_ord, dzh_host and dzh_ts, on the
RTL before the wrong-port refusal, gave 1,073.2 ps or more on every crossing.

A flat run of the whole large build, with every unit synthesized in one Yosys process, was not
tried. ABC alone took 67.5 minutes for the 268,953 gates of dzh_risk, and the speed script grows
faster than the gate count, so the ABC step of a flat run would take at least 6.6 hours.

Host TX buffers
~~~~~~~~~~~~~~~

Every port of dzh_ord has two host TX buffers of 256 bytes. They are kept in
``dzh_ord_host_store``, one ``dzh_ram_sp`` of 512-bit rows for all ports, 48 rows in the large
build and 24 in the small build. The wrapper builds either from two ``fakeram7_64x256`` macros
side by side, so one access moves four 16-byte beats. A gather register collects the eight host
words of a row, and the row is written in the cycle after its last word, ahead of any read. Each
port has four staging rows of 512 flops, filled in the order its frames will be sent. A row is
read as soon as it has been written, from the older buffer first, and from the other buffer only
once the older one is ready to send and wholly read. The rows of a buffer that txi discards or
risk refuses are therefore the newest ones in the staging rows and are dropped from there. Of the
ports with a free staging row and a row to read, the one with the fewest beats staged is served.
Read data is taken into the staging row in the cycle after the read, because a write in the
following cycle changes the macro output. A port takes its beats from its staging rows and starts
a host frame only once the first row of the frame is staged.

Before this storage was chosen, every port held its two buffers as even and odd 64-bit words in
two ``dzh_ram_1r1w`` banks of 32 words, twelve 2,048-bit flop arrays (24,576 flops) in the large
build and six (12,288 flops) in the small build. The RAM form was first written and synthesized as
a trial apart from the RTL, and the two forms were compared as follows.

Access rate
^^^^^^^^^^^

A single-port macro makes one access per cycle. The table gives the accesses needed while every
port of the large build sends host frames back to back.

.. list-table:: Accesses per cycle, six ports
   :header-rows: 1
   :widths: 60 20 20

   * - Case
     - 25G
     - 10G
   * - Beats taken by one port
     - 0.61 (20 in 33 cycles)
     - 0.24 (8 in 33 cycles)
   * - Reads, rows of two beats (one ``fakeram7_256x256``)
     - 1.82
     - 0.73
   * - Reads, rows of four beats, long frames
     - 0.91
     - 0.36
   * - Reads, rows of four beats, frames of 129 bytes
     - 1.09
     - 0.44
   * - Reads, rows of four beats, frames of 65 bytes
     - 1.21
     - 0.48
   * - Writes, rows of four beats
     - 0.125
     - 0.125

Rows of two beats cannot serve six ports at 25G even without writes. With rows of four beats the
long frames fit, but a frame that ends just past a row boundary needs one more read for a few
bytes, and at 25G that takes the need above one access per cycle while all six ports send. Such a
burst lasts only as long as the frames already stored, because the injection stream brings at most
one 8-byte word per cycle for all ports together. Over time the host frames of all ports therefore
need about 0.24 accesses per cycle with 256-byte frames, and one read and one write for every two
stream beats with one-word frames, which is exactly one access per cycle. The staging rows carry
the ports through the burst.

Results
^^^^^^^

Each storage was synthesized as its own top level with the settings of ``syn/synth.py`` (Yosys
with ``read_slang`` and ``SYNTHESIS`` defined, the ABC speed script and the constraints of the
unit runs) and timed with OpenSTA at the slow corner. Its ports therefore carry the assumed
input and output delays of 620.6 ps, while in dzh_ord the buffer state inputs come from txi flops.

.. list-table:: Host TX buffer storage alone, large build, slow corner, before placement
   :header-rows: 1
   :widths: 26 10 9 11 9 7 28

   * - Storage
     - Cells
     - Flops
     - Area (um\ :sup:`2`)
     - Slack (ps)
     - Levels
     - Worst path
   * - Flops, as in the RTL
     - 134,092
     - 25,344
     - 18,634.8
     - 2,093.1
     - 9
     - ``write_addr`` input to a buffer flop
   * - RAM, four staging rows, rows read as written
     - 72,809
     - 13,223
     - 12,911.9
     - 1,201.1
     - 26
     - ``head_buf`` input to the macro address
   * - RAM, four staging rows, rows read once the buffer is ready to send
     - 71,717
     - 13,090
     - 12,755.9
     - 1,318.3
     - 26
     - ``head_buf`` input to the macro address
   * - RAM, three staging rows, rows read once the buffer is ready to send
     - 47,320
     - 9,982
     - 10,065.1
     - 1,476.6
     - 22
     - ``buf_ready`` input to the macro address

The cells of the RAM forms include the two macros, and their area includes the 3,034.8 um\ :sup:`2`
of the macros at their Liberty area. The flops of the flop form include the 768 read data flops of
the banks. Because the flop cell has no enable, every buffer flop of the flop form has its own
hold multiplexer, and that logic and the read multiplexers make up the area outside the flops.

The rates were checked in a testbench that joins the storage to six copies of the start and beat
logic of the port for host frames, each feeding ``dzh_pcs_tx_enc`` and ``dzh_pcs_tx_gbx`` of the
RTL at 25G or 10G, and to a model of txi that writes one word per cycle after a header beat. It
compares every word sent with the word written, counts the beats that a port needed and did not
have, and counts the underruns of pcs_tx. The traffic was fixed frame lengths of 1 to 256 bytes,
random lengths, ports in turn and at random, all six ports or the two order ports held and then
released together with both buffers full, session frames granted after 2 to 20 cycles or refused,
and frames discarded when stored. The txi and port logic of that testbench are models of the RTL of
the time.

.. list-table:: Rate check, 6,000 to 30,000 cycles per run
   :header-rows: 1
   :widths: 40 12 48

   * - Storage
     - Runs
     - Result
   * - Flops, as in the RTL
     - 216
     - Every beat in time and every word correct. These runs give the reference start cycles.
   * - RAM, four staging rows, rows read as written
     - 728
     - Every beat in time and every word correct at both rates. Over 120 runs with session frames,
       refusals and discards (108,323 frames) 113 frames started 1 to 3 cycles later than with
       flops and every other frame in the same cycle. The one case traced was a frame behind an
       older frame of its port that risk refused, because the rows of a frame are read only once
       the older frame has been granted and wholly read, or freed.
   * - RAM, four staging rows, rows read once the buffer is ready to send
     - 496
     - Every beat in time and every word correct, but a frame that becomes ready on an idle port
       starts 2 cycles later than with flops, while its first row is read.
   * - RAM, three staging rows, either read rule
     - 1,104
     - One beat missing in the 7 runs with frames of 129, 130 and 131 bytes in which all six ports
       start together at 25G with both buffers full. Every other run passed.

Choice
^^^^^^

The RAM form with four staging rows, reading each row as soon as it is written, is the smaller
storage. It takes 12,911.9 um\ :sup:`2` against 18,634.8 um\ :sup:`2` for the flops, 31 % less,
and meets the clock by 1,201.1 ps, well above the 300 ps margin. In the testbench it sustained
host frames on all six ports at once at 25G and at 10G without a gap inside any frame, so a host
frame delays an order by no more than its own time on the line, as with the flops. If the figures
of the storage alone carry over, dzh_ord (62,909 um\ :sup:`2`) shrinks by about
5,700 um\ :sup:`2`. The RAM form was therefore taken into the RTL. The form with three staging
rows that was synthesized is 2,846.8 um\ :sup:`2` smaller, but three rows are not enough for the
burst of 129-byte frames above. The small build was not synthesized in either form.

In dzh_ord
^^^^^^^^^^

txi gives the store the last word of each frame, the state of each buffer and a drop pulse for
every discarded or refused buffer, which can come for both buffers of a port in the same cycle.
A last word with tkeep of zero ends the frame's data one word earlier, and the store counts its
rows to match the frame length that txi reports. The host beat passes a 16-to-1 multiplexer of
the staging rows before the field patch and ``tx_beat``.

``make synth-ord`` on this RTL gives dzh_ord 388,100 cells and 57,438.6 um\ :sup:`2` with a
worst slack of 584.0 ps (before the ACK fix of dzh_ord_sess, see Whole design), against 444,613 cells and 62,909 um\ :sup:`2` with
the flops, so the change saves about 5,470 um\ :sup:`2`. The store alone, synthesized by
``syn/synth.py --block`` as ``u_ord.u_host_store``, has 72,847 cells with the two macros, 13,224
flops and 12,916.5 um\ :sup:`2`, and meets the clock by 1,248.0 ps over 29 levels from the
``buf_drop`` input to a staging beat count. With 72,845 cells besides the macros it is over the
size of one layout run and is not among the layout blocks. In the dzh_ord netlist, the worst path from a staging
row through the field patch to ``tx_beat`` has 12 levels and meets the clock by 2,555.7 ps, and
the worst path to the macro address meets it by 991.5 ps.

The unit testbench of dzh_ord runs the store tests of ``dv/lists/ord.tests`` (``ord_store_*``).
They send host frames to the ports in turn with the line held in the first half of every period,
so that every port holds both buffers full and all ports then send together, at 10G and at 25G.
The frames are of 256, 65 and 129 bytes, of 64 and 128 bytes with an empty last beat, or of random
length mixed with orders, and some runs refuse or discard one buffer while the other is staged.
The stand-in for pcs_tx in most of them takes beats into a queue of eight blocks drained at the
line rate, so that beats are taken back to back at the start of a frame. Every byte on tx.beat is
compared with the testbench's own copy of the frame, and a cycle in which the stand-in is ready
inside a frame and finds no beat fails the test, as does the ``no_gap`` assertion of
``dzh_ord_chk``. The twelve large store tests were also run on copies of the RTL with faults put
in. With three staging rows in place of four, ``ord_store_129_25g`` failed on a gap in a frame and
the other eleven passed. With two rows seven of them failed, and without the count of an empty
last beat both tests of such frames failed.

Layout
------

Each unit is laid out alone by the stock OpenROAD flow for ASAP7. A unit has interface ports, so
its layout starts from the netlist that ``make synth`` wrote for the unit instance, or that
``syn/synth.py --build small`` wrote for an instance of the small build. The flow places the
design at 40% core utilisation with a placement density of 0.55, builds the clock tree, repairs
setup and hold, and routes. Parasitics of the routed layout are extracted with
the platform's OpenRCX rules before the final timing.

Timing repair before the clock tree and before global route may insert buffers up to 40 % of the
instances (``syn/pnr_repair.tcl``) in place of the flow's 20 %. A block is laid out alone, so each
of its inputs arrives 50 ps after the ideal clock edge while its own flops sit behind the clock
tree's insertion delay, and a block whose inputs go straight into flops needs a hold buffer chain
on nearly every input. The first layout of the dzh_feed walker block stopped at the 20 % limit.
The constraints and the sign-off checks are unchanged. The runs of dzh_ts, dzh_mac_rx, dzh_parse,
dzh_pcs_rx, dzh_pcs_tx and the dzh_ord port block were made before this change, with the flow's
budget, and were not repeated.

The constraints are those of the synthesis run, with ``core_clk`` (the ``clk`` port of a unit)
and every ``rx_clk`` at 3,103 ps and separate minimum and maximum delays on every port. The only
timing exceptions are the maximum and minimum delays of the clock crossings (see Clock crossings),
whose reasons are given in ``syn/constraints.sdc``. Reset paths are timed in the layout.

Sign-off
~~~~~~~~

A unit passes when it meets every row of the table below. After the flow's final report,
``syn/pnr_final.tcl`` writes the figures to ``6_dzh_final.rpt`` in the unit's report folder, and
``make pnr-report`` prints them for every run under ``build/pnr``, with the run time and peak
memory summed and taken from the stage logs.

.. list-table:: Sign-off criteria
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Criterion
   * - Routing
     - Every signal and clock net with two or more pins carries a routed wire.
   * - DRC
     - No violation is left in the detailed router's report (``5_route_drc.rpt``).
   * - Setup
     - Worst slack of at least 0 ps at the WC corner (SS) and the BC corner (FF).
   * - Hold
     - Worst slack of at least 0 ps at the WC and BC corners.
   * - Clock crossings
     - Worst slack of at least 0 ps each way between ``core_clk`` and every ``rx_clk``, at the WC
       and BC corners, against the maximum delays of Constraints.
   * - Pointer skew
     - At most half the capture period (1,551.5 ps) for each pointer at the WC and BC corners.
   * - Clocks
     - Every clock at 3,103 ps.

``make pnr-report`` exits with 0 when every run passes, 1 when a run misses a criterion and 2
when a run is not finished or a report, a section or a line of it cannot be read.

Units over about 30,000 cells are laid out as blocks, as described under Layout blocks.

Results
~~~~~~~

The table gives the runs that finished. A row names its RTL where that is not the current RTL
(Layouts and the current RTL). Cells are the standard cells after layout, including
the buffers, clock tree and hold cells that the flow adds, and excluding fill and tap cells.
Run time is the sum of the stage times on a shared machine with 4 threads (3 for dzh_parse, and
2 where the notes below say so).

.. list-table:: Layout of the units, extracted parasitics
   :header-rows: 1
   :widths: 14 10 8 8 6 8 8 8 8 5 8 9

   * - Unit
     - Instance
     - Cells
     - Area (um\ :sup:`2`)
     - Util. (%)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Run time (min)
     - Peak memory (MB)
   * - dzh_ts
     - ``u_ts_unit``, large build
     - 9,283
     - 1,210.7
     - 45.4
     - 1,586.9
     - 20.3
     - 2,073.8
     - 27.1
     - 0
     - 47.9
     - 3,741
   * - dzh_mac_rx
     - ``g_port_0_u_mac_rx``, large build
     - 13,844
     - 1,750.0
     - 43.8
     - 1,245.1
     - 37.9
     - 1,936.0
     - 28.5
     - 0
     - 28.1
     - 4,671
   * - dzh_parse
     - ``g_port_0_u_parser``, large build, RTL of release 1.0
     - 30,850
     - 3,529.0
     - 45.2
     - 345.5
     - 33.9
     - 1,510.6
     - 27.2
     - 0
     - 200.7
     - 8,692
   * - dzh_pcs_rx
     - ``g_port_0_u_pcs_rx``, large build, RTL of release 1.0
     - 22,327
     - 2,768.5
     - 41.8
     - 1,191.6
     - 21.7
     - 2,213.8
     - 29.6
     - 0
     - 41.5
     - 7,582
   * - dzh_pcs_tx
     - ``g_port_0_u_pcs_tx``, large build, RTL of release 1.0
     - 18,918
     - 2,590.4
     - 42.5
     - 1,399.5
     - 35.7
     - 1,648.7
     - 31.0
     - 0
     - 41.7
     - 7,367
   * - dzh_ord, port block
     - ``u_ord_g_port_0_u_port``, large build
     - 5,185
     - 481.2
     - 1.4
     - 561.5
     - 79.4
     - 1,222.4
     - 40.7
     - 0
     - 47.6
     - 9,048
   * - dzh_feed, walker block
     - ``g_venue_0_u_feed_u_walk``, large build, RTL before the settle path
     - 17,763
     - 2,204.4
     - 48.3
     - 39.6
     - 34.6
     - 1,029.0
     - 28.6
     - 0
     - 24.7
     - 5,884
   * - dzh_host, event queue block
     - ``u_host_u_evt``, large build
     - 20,699
     - 2,872.6
     - 44.9
     - 1,485.4
     - 48.0
     - 1,692.6
     - 29.4
     - 0
     - 46.3
     - 7,565
   * - dzh_trig, rule evaluator block
     - ``g_venue_0_u_trig_u_eval``, large build
     - 36,660
     - 4,566.6
     - 50.8
     - 763.3
     - 73.5
     - 1,816.4
     - 26.2
     - 0
     - 76.7
     - 10,102
   * - dzh_ord, host TX injection block
     - ``u_ord_u_txi``, large build
     - 10,686
     - 1,431.3
     - 43.6
     - 1,164.9
     - 30.6
     - 1,542.3
     - 27.5
     - 0
     - 18.9
     - 3,835
   * - dzh_feed, event queue block
     - ``g_venue_0_u_feed_u_event_queue``, large build
     - 10,118
     - 1,271.7
     - 44.7
     - 1,186.3
     - 24.2
     - 1,555.7
     - 28.3
     - 0
     - 36.3
     - 4,230
   * - dzh_feed, intake block
     - ``g_venue_0_u_feed_u_intake``, large build
     - 7,450
     - 969.2
     - 49.7
     - 1,442.6
     - 24.3
     - 1,661.6
     - 28.4
     - 0
     - 13.6
     - 2,642
   * - dzh_feed, arbiter block
     - ``g_venue_0_u_feed_u_arb``, large build
     - 3,932
     - 380.7
     - 51.0
     - 1,099.7
     - 9.6
     - 1,508.1
     - 29.7
     - 0
     - 7.6
     - 3,522
   * - dzh_host, table engine block
     - ``u_host_u_tbl``, large build
     - 8,924
     - 931.2
     - 18.5
     - 1,186.5
     - 15.2
     - 1,558.6
     - 24.8
     - 0
     - 32.4
     - 4,596
   * - dzh_host, TX injection block
     - ``u_host_u_txi``, large build
     - 961
     - 126.2
     - 48.9
     - 1,649.6
     - 16.5
     - 1,763.9
     - 36.1
     - 0
     - 6.3
     - 1,622
   * - dzh_host, AXI4-Lite block
     - ``u_host_u_axil``, large build
     - 920
     - 118.6
     - 59.9
     - 1,615.0
     - 9.2
     - 1,755.3
     - 33.2
     - 0
     - 2.8
     - 1,220
   * - dzh_host, order log block
     - ``u_host_u_log``, large build
     - 4,137
     - 2,178.0
     - 41.4
     - 1,422.4
     - 21.3
     - 1,711.9
     - 9.1
     - 0
     - 31.9
     - 2,719
   * - dzh_host, slow-path port block
     - ``u_host_u_slow_g_port_0_u_port``, large build
     - 17,317
     - 3,793.9
     - 43.7
     - 1,415.4
     - 43.3
     - 1,722.6
     - 15.3
     - 0
     - 33.4
     - 6,328
   * - dzh_feed, line buffer block
     - ``g_venue_0_u_feed_u_line_a``, large build, line RTL before the verdict fix
     - 40,006
     - 26,153.6
     - 41.0
     - 80.1
     - 53.8
     - 991.7
     - 17.4
     - 0
     - 107.4
     - 16,541
   * - dzh_pcs_rx
     - ``g_port_0_u_pcs_rx``, small build
     - 10,167
     - 1,376.5
     - 43.1
     - 1,306.0
     - 32.8
     - 1,479.3
     - 30.4
     - 0
     - 68.8
     - 4,039

Every net of these runs was routed. The runs were made by the following commands, each followed
by ``make pnr-report``:

* dzh_ts: ``make pnr PNR_UNIT=u_ts_unit``. Its final report was run again with
  ``PNR_TARGET=do-6_report`` to write ``6_dzh_final.rpt``, and the run time includes that step.
* dzh_mac_rx: ``make pnr PNR_UNIT=g_port_0_u_mac_rx NUM_CORES=2``, after
  ``syn/synth.py --instance dzh_t2t_g_port_0_u_mac_rx`` (11,815 cells, 1,579.6 ps before
  placement), on the current RTL, with 2 threads beside other layouts. After the clock tree, 328
  endpoints missed hold, and the repair placed 1,003 hold buffers. Its worst setup and hold paths
  start at ``line.beat`` inputs.
* dzh_parse: ``make pnr PNR_UNIT=g_port_0_u_parser NUM_CORES=3``, after ``make synth-parse``
  (777.3 ps before placement). Its 5,873 interface pins did not fit the die edge at two-track
  spacing, so ``syn/config.mk`` places pins one track apart, which the dzh_ts and dzh_mac_rx runs
  did not. Its worst paths start at ``frame.beat`` inputs. The run time includes the stages of a
  first attempt that stopped at pin placement.
* dzh_pcs_rx: ``make pnr PNR_UNIT=g_port_0_u_pcs_rx NUM_CORES=4``, after
  ``syn/synth.py --instance dzh_t2t_g_port_0_u_pcs_rx`` (21,368 cells, 1,604.5 ps before
  placement). Its worst hold paths start at the ``rst`` and ``csr.req`` inputs. The run predates
  the clock crossing constraints, so its crossings were not timed.
* dzh_pcs_tx: ``make pnr PNR_UNIT=g_port_0_u_pcs_tx NUM_CORES=4``, after
  ``syn/synth.py --instance dzh_t2t_g_port_0_u_pcs_tx`` (1,721.9 ps before placement). Its worst
  setup path at both corners runs from the ``rst`` input to the ``tx.ready`` output.
* dzh_ord port block: ``make pnr PNR_UNIT=u_ord_g_port_0_u_port NUM_CORES=4``, after
  ``syn/synth.py --block 'dzh_ord_port$dzh_t2t.u_ord.g_port[0].u_port'`` (2,504 cells, 1,147.8 ps
  before placement, on the current RTL, whose resend and log hold a feed port ties off), at the
  0.8 % utilisation of ``syn/config.mk``, with 4 threads beside a two-core CI run. Its worst setup
  path runs from the ``host_desc`` input to the ``alloc_ipid`` output and its worst hold path from
  ``host_desc`` to a flop. Global and detailed route of the die sized for its 9,859 pins took 21 of
  its 47.6 minutes.
* dzh_feed walker block: ``make pnr PNR_UNIT=g_venue_0_u_feed_u_walk NUM_CORES=4``, after
  ``syn/synth.py --block 'dzh_feed_walk$dzh_t2t.g_venue[0].u_feed.u_walk'`` (13,284 cells,
  441.4 ps before placement). After the clock tree, 922 endpoints missed hold by up to 211 ps, and
  the repair placed 3,220 hold buffers, which the larger buffer budget of ``syn/pnr_repair.tcl``
  allows (see Layout). Its worst setup path at the slow corner runs from the ``entry`` input to
  the ``malformed_event`` output, which crosses the block without a flop and so spends both port
  delays.
* dzh_host event queue block: ``make pnr PNR_UNIT=u_host_u_evt NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_host_evt$dzh_t2t.u_host.u_evt'`` (17,807 cells, 2,074.1 ps before
  placement), on the current RTL, with 2 threads beside other layouts. After the clock tree, 347
  endpoints missed hold, and the repair placed 3,338 hold buffers. Its worst setup path at both
  corners runs from the ``rst`` input to the ``m_axis_tvalid`` output.
* dzh_trig rule evaluator block: ``make pnr PNR_UNIT=g_venue_0_u_trig_u_eval NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_trig_eval$dzh_t2t.g_venue[0].u_trig.u_eval'`` (24,833 cells,
  1,195.0 ps before placement), on the current RTL, with 2 threads beside other layouts. After the
  clock tree, 815 endpoints missed hold, and the repair placed 10,536 hold buffers, 29 % of the
  36,660 cells after layout.
* dzh_ord host TX injection block: ``make pnr PNR_UNIT=u_ord_u_txi NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_ord_txi$dzh_t2t.u_ord.u_txi'`` (9,703 cells, 1,253.9 ps before
  placement), on the current RTL, with 2 threads beside other layouts. After the clock tree, 218
  endpoints missed hold, and the repair placed 698 hold buffers.
* dzh_feed event queue block: ``make pnr PNR_UNIT=g_venue_0_u_feed_u_event_queue NUM_CORES=4``,
  after ``syn/synth.py --block 'dzh_feed_event_queue$dzh_t2t.g_venue[0].u_feed.u_event_queue'``
  (8,861 cells, 1,335.7 ps before placement), on the RTL of release 1.0, which synthesizes to the
  same netlist as the current RTL (see Layouts and the current RTL).
* dzh_feed intake and arbiter blocks: ``make pnr PNR_UNIT=<block> NUM_CORES=2``, side by side
  with 2 threads each beside other layouts, after ``syn/synth.py --block`` with
  ``'dzh_feed_intake$dzh_t2t.g_venue[0].u_feed.u_intake'`` (5,301 cells, 1,439.5 ps before
  placement) and ``'dzh_feed_arb$dzh_t2t.g_venue[0].u_feed.u_arb'`` (2,867 cells, 1,170.1 ps), on
  the current RTL. After the clock tree, 1,004 endpoints of the intake missed hold and the repair
  placed 1,374 hold buffers. The arbiter had no hold violation.
* dzh_host table engine block: ``make pnr PNR_UNIT=u_host_u_tbl NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_host_tbl$dzh_t2t.u_host.u_tbl'`` (4,692 cells, 1,443.4 ps before
  placement), at the 12 % utilisation of ``syn/config.mk``, on the current RTL, with 2 threads
  beside other layouts. After the clock tree, 196 endpoints missed hold, and the repair placed 791
  hold buffers.
* dzh_host TX injection block: ``make pnr PNR_UNIT=u_host_u_txi NUM_CORES=4``, after
  ``syn/synth.py --block 'dzh_host_txi$dzh_t2t.u_host.u_txi'`` (682 cells, 2,215.0 ps before
  placement), on the RTL of release 1.0, which synthesizes to the same netlist as the current RTL
  (see Layouts and the current RTL).
* dzh_host AXI4-Lite block: ``make pnr PNR_UNIT=u_host_u_axil NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_host_axil$dzh_t2t.u_host.u_axil'`` (439 cells, 2,288.7 ps before
  placement), on the current RTL, with 2 threads beside other layouts. After the clock tree, 98
  endpoints missed hold, and the repair placed 222 hold buffers. Its worst paths start at the
  ``rst`` input.
* dzh_host order log block: ``make pnr PNR_UNIT=u_host_u_log NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_host_log$dzh_t2t.u_host.u_log'`` (3,531 cells, 2,072.8 ps before
  placement). Its one ``fakeram7_64x256`` buffer macro was placed by the flow's macro placer on
  the die of the 40 % utilisation. After the clock tree the repair placed 581 hold buffers, and
  its worst hold path at the fast corner ends at a data input of the macro.
* dzh_host slow-path port block: ``make pnr PNR_UNIT=u_host_u_slow_g_port_0_u_port
  NUM_CORES=2``, after ``syn/synth.py --block
  'dzh_host_slow_port$dzh_t2t.u_host.u_slow.g_port[0].u_port'`` (14,003 cells, 1,818.4 ps before
  placement). Like the order log block, its one ``fakeram7_64x256`` row macro was placed by the
  flow's macro placer on the die of the 40 % utilisation (95.3 um square), and the flow's clock
  tree was used as it is. That tree drives the macro from its own branch and balances it against
  the flops with four delay buffers. Timed with OpenSTA on the final database and parasitics, the
  macro clock pin is reached 270.0 ps after the clock input at WC and 143.9 ps at BC, within the
  133.3 to 278.5 ps of the flop clock pins over both corners. After the clock tree, 590 endpoints
  missed hold by up to 273.7 ps, and the repair placed 3,459 hold buffers. Its worst hold path
  at the fast corner ends at a data input of the macro.
* dzh_feed line buffer block: ``make pnr PNR_UNIT=g_venue_0_u_feed_u_line_a NUM_CORES=2``, after
  ``syn/synth.py --block 'dzh_feed_line$dzh_t2t.g_venue[0].u_feed.u_line_a'`` (33,580 cells,
  524.7 ps before placement). Its seven macros were placed by the flow's macro placer on the die
  of the 40 % utilisation, with the flow's clock tree (see Block layouts). Its worst setup path at
  both corners runs from the ``payload`` input to the ``head`` output, and its worst hold path at
  the fast corner ends at a data input of a record RAM macro.
* dzh_pcs_rx, small build: ``make pnr PNR_BUILD=small PNR_UNIT=g_port_0_u_pcs_rx NUM_CORES=2``,
  after ``syn/synth.py --build small --instance dzh_t2t_g_port_0_u_pcs_rx`` (9,224 cells,
  1,397.7 ps before placement), with the clock crossing constraints. Its FIFO and read logic are
  the RTL of the large build's unit at 10G with the narrower entry of the 32-bit word. The large
  build's unit (55,811 cells) was not laid out again, because its layout did not fit in the memory
  left beside another layout run. The first start of this run was stopped from outside during
  detailed routing and the flow was started again from the floorplan, so the run time is that of
  the second start and the synthesis step of the first. Detailed routing took 54.9 of the
  69.7 minutes of wall time on two threads. The worst setup path at WC runs on ``rx_clk`` from
  ``u_sync_config.stage`` to ``u_fault.fault``, and at BC it is the read pointer path into its
  synchronizer. The worst hold paths start at ``rx_word`` inputs.

.. list-table:: Clock crossings of the small build's dzh_pcs_rx layout, extracted parasitics
   :header-rows: 1
   :widths: 26 10 10 54

   * - Crossing
     - WC (ps)
     - BC (ps)
     - Worst path at WC
   * - ``rx_clk`` to ``core_clk``, slack over all paths
     - 1,393.7
     - 1,479.9
     - ``u_fifo.u_sync_write.d[3]`` to ``u_fifo.u_sync_write.stage[3]``
   * - ``rx_clk`` to ``core_clk``, slack over data paths
     - 1,844.9
     - 2,544.8
     - ``u_fifo.storage[1][48]`` to ``u_fifo.read_gray_bin[2]``
   * - ``core_clk`` to ``rx_clk``, slack over all paths
     - 1,391.1
     - 1,479.3
     - ``read_gray[3]`` to ``u_fifo.u_sync_read.stage[3]``
   * - ``core_clk`` to ``rx_clk``, slack over data paths
     - 2,931.7
     - 3,025.8
     - ``ber_window[18]`` to ``u_sync_config.stage[82]``
   * - Write pointer skew, with the ``core_clk`` latency spread
     - 62.3 (30.1)
     - 33.7 (21.7)
     - Limit 1,551.5 ps
   * - Read pointer skew, with the ``rx_clk`` latency spread
     - 59.9 (26.0)
     - 28.5 (15.9)
     - Limit 1,551.5 ps

Every crossing keeps more than 1,390 ps of slack at both corners, and the largest pointer skew is
62.3 ps. The layout meets every sign-off criterion, including the crossings.

The worst setup path of dzh_ts starts at its ``rst`` input, which the layout buffers to every
flop of the unit. Its worst hold paths start at ``csr.req`` inputs with the 50 ps minimum input
delay.

Layouts and the current RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A layout signs off the netlist it was given. Each unit and block whose layout met sign-off was
synthesized twice with the current ``syn/synth.py``: from the ``rtl`` tree of the commit before
the one that recorded its layout, and from the current RTL. The first netlist has the cell count
given with each layout where one was given, except the dzh_ord port block (2,511 cells against
the 2,509 given). The two netlists were compared as text. Where they differ, every block and
dzh_mac_rx was laid out again on the current RTL with ``make pnr NUM_CORES=2`` (``NUM_CORES=4``
for the dzh_ord port block), up to five runs at a time on the eight cores of the machine, beside a
two-core CI run for part of the time, and Results gives the new layouts that met sign-off (the
walker's is described under Block layouts). dzh_parse, whose last layout took 200 minutes, and
dzh_pcs_tx, which has 39,531 cells with its RS-FEC transmit path, were not laid out again. The
large build's dzh_pcs_rx was laid out on the RTL of release 1.0 and was not compared, because its
RS-FEC receive path alone tells the two apart, and the dzh_feed line buffer block is described
under Block layouts. Cells are before placement and exclude the fakeram macros.

.. list-table:: Layouts and the current RTL
   :header-rows: 1
   :widths: 12 40 12 12 10 14

   * - Unit
     - Instance or block
     - Cells laid out first
     - Cells, current RTL
     - Netlist
     - Current RTL meets sign-off
   * - dzh_ts
     - ``u_ts_unit``
     - 7,459
     - 7,459
     - same
     - yes
   * - dzh_mac_rx
     - ``g_port_0_u_mac_rx``
     - 10,693
     - 11,815
     - differs
     - yes
   * - dzh_parse
     - ``g_port_0_u_parser``
     - 24,739
     - 24,690
     - differs
     - not laid out
   * - dzh_pcs_rx
     - ``g_port_0_u_pcs_rx``, small build
     - 9,224
     - 9,224
     - same
     - yes
   * - dzh_pcs_tx
     - ``g_port_0_u_pcs_tx``
     - 17,042
     - 39,531
     - differs
     - not laid out
   * - dzh_ord
     - ``u_ord_g_port_0_u_port``
     - 2,511
     - 2,504
     - differs
     - yes
   * - dzh_ord
     - ``u_ord_u_txi``
     - 9,243
     - 9,703
     - differs
     - yes
   * - dzh_feed
     - ``g_venue_0_u_feed_u_walk``
     - 13,284
     - 34,272
     - differs
     - no, stopped in global route
   * - dzh_feed
     - ``g_venue_0_u_feed_u_event_queue``
     - 8,861
     - 8,861
     - same
     - yes
   * - dzh_feed
     - ``g_venue_0_u_feed_u_intake``
     - 4,894
     - 5,301
     - differs
     - yes
   * - dzh_feed
     - ``g_venue_0_u_feed_u_arb``
     - 2,934
     - 2,867
     - differs
     - yes
   * - dzh_trig
     - ``g_venue_0_u_trig_u_eval``
     - 24,570
     - 24,833
     - differs
     - yes
   * - dzh_host
     - ``u_host_u_evt``
     - 18,002
     - 17,807
     - differs
     - yes
   * - dzh_host
     - ``u_host_u_tbl``
     - 4,605
     - 4,692
     - differs
     - yes
   * - dzh_host
     - ``u_host_u_txi``
     - 682
     - 682
     - same
     - yes
   * - dzh_host
     - ``u_host_u_axil``
     - 441
     - 439
     - differs
     - yes
   * - dzh_host
     - ``u_host_u_log``
     - 3,530
     - 3,530
     - same
     - yes
   * - dzh_host
     - ``u_host_u_slow_g_port_0_u_port``
     - 14,003
     - 14,003
     - same
     - yes

Units laid out as blocks
~~~~~~~~~~~~~~~~~~~~~~~~

dzh_feed, dzh_book, dzh_trig, dzh_risk, dzh_ord and dzh_host are over about 30,000 cells in both
builds. Their sizes come from ``dzh_pkg`` and from fixed parameters of their submodules, so a
smaller size would need a new build choice in the RTL. They are laid out as blocks instead (see
Layout blocks and Block layouts).

Layout blocks
~~~~~~~~~~~~~

A layout run of about 30,000 cells takes over three hours on this machine (dzh_parse, 30,850
cells, 200.7 minutes and 8.7 GB), and about 60,000 cells need 18 GB. A unit over about 30,000
cells is therefore laid out as blocks. A block is one submodule of the unit at full size,
synthesized and timed alone with the constraints of a unit instance. Its logic and pipeline stages
are those of the product, and only its neighbours are replaced by the input and output delays of
its ports. One instance stands for a group of identical instances, for example one of the four
banks of dzh_book.

A block is synthesized by ``syn/synth.py --block <module>``, where the module is named as
``read_slang`` elaborates it: the definition name, ``$`` and the instance path from ``dzh_t2t``.
The netlist goes to ``build/syn/<name>/netlist.v`` and the report to
``build/syn/report_<name>.md``. The name is ``dzh_t2t`` and the instance path with every other
character replaced by ``_``, as for a unit instance, so ``make pnr`` takes the block by that name
without the ``dzh_t2t_`` prefix:

.. code-block:: sh

   syn/synth.py --block 'dzh_book_bank$dzh_t2t.g_venue[0].u_book_unit.g_bank[0].u_bank'
   make pnr PNR_UNIT=g_venue_0_u_book_unit_g_bank_0_u_bank

With ``--build small`` the block is taken from the small build into ``build/syn-small`` and is laid
out with ``PNR_BUILD=small``. ``syn/config.mk`` gives ``u_host_u_tbl`` and ``u_ord_g_port_0_u_port``
a core utilisation of 12 % and 0.8 % in place of 40 %, because their 3,978 and 9,859 ports do not
fit on the edge of a 40 % die at one-track spacing. The port block holds only 284.6 um\ :sup:`2`
of cells since its host buffers moved into one RAM, so 0.8 % gives it about the die that 10 %
gave the 3,393.9 um\ :sup:`2` of the block with the buffers in flops.

Blocks
^^^^^^

Each block below was synthesized by ``syn/synth.py --block``, on the large build unless the row
says otherwise. Cells exclude the fakeram macros, and slack is the worst slack at the slow corner
before placement. The run time is an estimate, ``47.9 min * (cells / 7,320) ** 1.15``, fitted to
the synthesis cells and layout run times of dzh_ts and dzh_parse, and it does not account for
macros. The rows of the fourteen blocks that have a layout that met sign-off, on the current or
on an earlier RTL, give the current RTL: those blocks were synthesized again on it to compare
their netlists with the ones laid out (Layouts and the current RTL, and Block layouts for the
line buffer block). The other rows are of one run each on earlier RTL. The line buffer block had
14,695 cells more than its first run and 3,883 flops, on the RTL that keeps waiting verdicts in
the packet records and applies settle events to them (dzh_feed_settle), and the walker grew with
the same change (Block layouts).

.. list-table:: Layout blocks
   :header-rows: 1
   :widths: 10 34 8 10 7 10 7 10

   * - Unit
     - Block
     - Alike
     - Cells
     - Macros
     - Slack (ps)
     - Levels
     - Run time (min)
   * - dzh_feed
     - ``g_venue_0_u_feed_u_extract``
     - 1
     - 37,449
     - 0
     - 1,856.3
     - 13
     - 315
   * - dzh_feed
     - ``g_venue_0_u_feed_u_tbl``
     - 1
     - 66,084
     - 0
     - 1,401.1
     - 11
     - 600
   * - dzh_feed
     - ``g_venue_0_u_feed_u_line_a``
     - 2
     - 33,162
     - 7
     - 788.7
     - 26
     - 272
   * - dzh_feed
     - ``g_venue_0_u_feed_u_walk``
     - 1
     - 34,272
     - 0
     - 408.4
     - 28
     - 285
   * - dzh_feed
     - ``g_venue_0_u_feed_u_event_queue``
     - 1
     - 8,861
     - 0
     - 1,335.7
     - 10
     - 60
   * - dzh_feed
     - ``g_venue_0_u_feed_u_intake``
     - 1
     - 5,301
     - 0
     - 1,439.5
     - 9
     - 35
   * - dzh_feed
     - ``g_venue_0_u_feed_u_arb``
     - 1
     - 2,867
     - 0
     - 1,170.1
     - 14
     - 15
   * - dzh_book
     - ``g_venue_0_u_book_unit_g_bank_0_u_bank``
     - 4
     - 15,636
     - 20
     - 1,801.2
     - 13
     - 115
   * - dzh_book
     - ``g_venue_0_u_book_unit_u_lookup``
     - 1
     - 3,405
     - 24
     - 1,735.9
     - 3
     - 20
   * - dzh_trig
     - ``g_venue_0_u_trig_u_eval``
     - 1
     - 24,833
     - 0
     - 1,195.0
     - 26
     - 195
   * - dzh_risk
     - ``u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank``
     - 8
     - 17,122
     - 16
     - 729.9
     - 24
     - 125
   * - dzh_ord
     - ``u_ord_u_sess``
     - 1
     - 29,393
     - 0
     - 1,806.8
     - 13
     - 235
   * - dzh_ord
     - ``u_ord_u_verdict``
     - 1
     - 39,196
     - 0
     - 780.1
     - 33
     - 330
   * - dzh_ord
     - ``u_ord_u_tmpl``
     - 1
     - 35,037
     - 2
     - 1,711.7
     - 26
     - 290
   * - dzh_ord
     - ``u_ord_g_port_0_u_port``
     - 4
     - 2,504
     - 0
     - 1,147.8
     - 14
     - 15
   * - dzh_ord
     - ``u_ord_u_log``
     - 1
     - 8,188
     - 0
     - 1,684.3
     - 5
     - 54
   * - dzh_ord
     - ``u_ord_u_txi``
     - 1
     - 9,703
     - 0
     - 1,253.9
     - 15
     - 65
   * - dzh_ord
     - ``u_ord_g_session_0_u_queue``
     - 8
     - 7,097
     - 0
     - 1,464.9
     - 9
     - 45
   * - dzh_host
     - ``u_host_u_rej``
     - 1
     - 31,602
     - 0
     - 2,097.4
     - 9
     - 260
   * - dzh_host
     - ``u_host_u_evt``
     - 1
     - 17,807
     - 0
     - 2,074.1
     - 10
     - 135
   * - dzh_host
     - ``u_host_u_slow_g_port_0_u_port``
     - 6
     - 14,003
     - 1
     - 1,818.4
     - 1
     - 100
   * - dzh_host
     - ``u_host_u_tbl``
     - 1
     - 4,692
     - 0
     - 1,443.4
     - 9
     - 30
   * - dzh_host
     - ``u_host_u_log``
     - 1
     - 3,530
     - 1
     - 2,072.8
     - 7
     - 20
   * - dzh_host
     - ``u_host_u_txi``
     - 1
     - 682
     - 0
     - 2,215.0
     - 4
     - 5
   * - dzh_host
     - ``u_host_u_axil``
     - 1
     - 439
     - 0
     - 2,288.7
     - 2
     - 5
   * - dzh_risk
     - ``u_risk_unit_u_check_u_session``, small build
     - 1
     - 10,784
     - 0
     - 1,029.2
     - 18
     - 75

Seven blocks are over 30,000 cells. ``u_feed.u_tbl`` (66,084 cells) is more than twice the size
and would need about 18 GB, so it cannot be laid out on this machine at full size. Its 13,074
flops hold the shadow and active copies of the 32 message types and their eight field
descriptors. ``u_ord.u_verdict`` (39,196), ``u_feed.u_extract`` (37,449), ``u_ord.u_tmpl``
(35,037) and ``u_host.u_rej`` (31,602) are over the size by 5 to 31 %, and each run is estimated
to take longer than that of dzh_parse. ``u_feed.u_line_a`` (33,162) and ``u_feed.u_walk``
(34,272) grew over the size with the settle path and were taken into layout all the same (see
Block layouts). ``u_ord.u_log`` went from
30,708 to 8,188 cells when its queue per order port went from eight orders to two, and it has
not been laid out.

dzh_risk_session is over the size at full size and is given as a block of the small build, with
two sessions and one order port in place of eight and two. Its stages and field widths are those
of the large build, but the session multiplexers are narrower, so its timing is better than that
of the large build.

Block layouts
^^^^^^^^^^^^^

Each block below was laid out after its ``syn/synth.py --block`` run with ``make pnr`` on 2 to
4 threads. Twelve blocks meet every sign-off criterion on the current RTL, on the netlist that it
synthesizes to (Layouts and the current RTL), and their figures are in Results:
``u_ord_g_port_0_u_port``, ``u_ord_u_txi``, ``u_host_u_evt``, ``g_venue_0_u_trig_u_eval``,
``g_venue_0_u_feed_u_event_queue``, ``g_venue_0_u_feed_u_intake``, ``g_venue_0_u_feed_u_arb``,
``u_host_u_tbl``, ``u_host_u_txi``, ``u_host_u_axil``, ``u_host_u_log`` and
``u_host_u_slow_g_port_0_u_port``. The walker block ``g_venue_0_u_feed_u_walk`` met it on the
RTL before the settle path, and the line buffer block ``g_venue_0_u_feed_u_line_a`` on the line
RTL before the verdict fix of design review row 43. No layout of the current RTL of either has met
it (see below). The first layout of ``u_ord_g_session_0_u_queue`` (7,097 cells)
stopped in clock tree synthesis: 1,133 endpoints missed hold by up to 110.8 ps, nearly all of them
flops written straight from the block's inputs, and the repair reached the 40 % budget with 3,457
hold buffers placed. The first layout of
``g_venue_0_u_feed_u_walk`` stopped in clock tree synthesis: 922 endpoints missed hold by up to
211 ps, and the repair stopped at the flow's limit of 20 % buffers with 3,058 hold buffers placed
and 45.0 ps of hold still missing. With the budget of 40 % it placed 3,220 hold buffers.

The current walker RTL keeps waiting verdicts pending and applies settle events to them, and the
block grew from 13,284 to 34,272 cells and from 1,740 to 4,714 flops. It was laid out once, by
``make pnr PNR_UNIT=g_venue_0_u_feed_u_walk NUM_CORES=2`` at 40 % utilisation with 2 threads
beside other layouts. After the clock tree, 3,529 endpoints missed hold by up to 327.6 ps, and the
repair left 253.2 ps missing after placing 7 buffers. After the first global route, which had no
overflow (18.3 % of the routing resources used), the repair met hold with 37 more buffers and
brought the worst setup slack at WC from -126.6 to -7.4 ps, on the path from the ``entry`` input
to the ``malformed_event`` output, which crosses the block without a flop. The incremental global
route after that repair stopped with ``GRT-0232``, routing congestion too high, 50 minutes into
the global route stage, with 41,908 cells placed. The run has no sign-off figures. 
Three more runs followed at 30 % utilisation with a placement density of 0.50. The first, on the
same RTL, left hold missed by 287.0 ps after the repair at the clock tree, and after global route
the repair met hold and
left -26.1 ps of setup at WC on that path. It was stopped in the incremental global route. The
walker now registers its events and counter steps at its outputs, where dzh_feed registered them
before, so the events and counters change in the same cycles at the unit's ports and the block
meets the clock by 937.8 ps before placement (36,252 cells). On it the repair placed 9,852 hold
buffers after the clock tree and met hold, and the first global route stopped with a total
overflow of 1,610, all 661 congested regions lying within 10 um of the die edge where its 2,158
pins sat at one-track spacing. With the pins four
tracks apart (``DZH_PINS_g_venue_0_u_feed_u_walk`` in ``syn/config.mk``) the global route had no
overflow, the repair after it found no setup violation and met hold, and detailed route left 10,394
violations after its first pass. The kernel stopped that run for lack of memory at 14.8 GB during
the first optimization pass, 54 minutes into detailed route with three threads.

The dzh_feed line buffer block ``g_venue_0_u_feed_u_line_a`` holds seven macros: the four line
banks (``fakeram7_256x256``) and the three 39-bit columns of the packet record RAM
(``fakeram7_2048x39``). It was laid out with the flow's floorplan, macro placer and clock tree
settings, as the two blocks with one macro were, by ``make pnr
PNR_UNIT=g_venue_0_u_feed_u_line_a NUM_CORES=2`` with 2 threads beside other work. The die is
254.7 um square at 40 % utilisation, and the macros take 21,332.9 of the 25,543.7 um\ :sup:`2`
of cells. The macro placer put the banks in two rows of two at the lower right and the record
columns side by side at the lower left. The clock tree drives the macros from a branch of their
own. After the clock tree, on parasitics estimated from placement, the clock pin of a record
macro is reached 430.9 ps after the clock input at WC and a flop 265.6 ps after it, and 2,993
endpoints missed hold by up to 260.4 ps, the worst at data inputs of the record macros. The
repair placed 3,301 hold buffers and met hold. The worst setup slack was then 4.2 ps at WC, on
the path from ``payload[170]`` to ``head[365]``, which crosses the block without a flop and passes
seven hold buffers. Global route left no overflow, and its repair placed 205 more hold buffers.
The detailed router left 10,855 violations after its first pass and none after its seventh. With
extracted parasitics the setup slack of that path is 80.1 ps at WC, and the block meets every
sign-off criterion. The run took 107.4 minutes and 16.5 GB, most of both in detailed route.

That layout predates the current line RTL, in which a new packet record takes the verdict and
settle event of its first payload beat's cycle and the verdict of the cycle before. With those
added, and before the count of the head was reworked, the block had 33,949 cells and 642.8 ps of
slack before placement, and two layouts missed sign-off. The first, at 40 % utilisation, stopped
in detailed placement, where nine ``DFFHQx4`` flops that the placement repair had upsized found no
legal site. The second, at the 35 % that ``syn/config.mk`` now gives the block, ended global route
with 46,266 cells and -22.6 ps of setup slack at WC on the path from ``payload`` to ``head.valid``
through hold buffers, and was stopped in detailed route at 23.0 GB with 4 threads. A third run of
the same netlist with 2 threads reached the same -22.6 ps after global route and was stopped.

The current line RTL applies the verdict and settle event to each source of the head before the
select, counts the keep lanes in a tree, and gives the head's end and valid as small compares of
the input byte count against ranges worked out from flops. A Yosys equivalence check of every
output and next-state bit against the line module before the change found no difference. The
block now has 33,162 cells and 788.7 ps of slack before placement, with ``settle`` to the head
verdict bits as the worst path and ``payload`` to ``head.valid`` at 914.8 ps (681.0 ps before).
Its layout at 35 % with 2 threads met setup and hold after global route (0.01 ps of setup slack
at WC after the repair, which started from -94.6 ps on the same ``payload`` to ``head`` paths
through hold buffers, and 0.42 ps of hold slack). The detailed router left 13,471 violations after
its first pass, and the kernel stopped it for lack of memory at 24.3 GB, 65 minutes into detailed
route, during the second pass. So no layout of the current line RTL meets sign-off. A further run
would need a machine with more memory than the 24 GB here.

The blocks with columns of fakeram macros are laid out on a die sized to their macros, and a
script of their own, ``syn/pnr_bank_macros.tcl``, places the macros in place of the flow's macro
placer. The lookup's second layout ran a copy of it that differed only in the instance names it
matched, and the two were later merged into the one script. A bank holds two copies of two rows of ``fakeram7_2048x39`` macros, five 39-bit
columns wide in the dzh_book bank and four in the dzh_risk bank. The lookup block holds its two
hash tables in the same shape, six columns wide, with table 0 in the place of copy 0. The four
macros of a column face one vertical channel 12 um wide, copy 0 in the lower macro row and copy 1
in the upper one. Every macro is mirrored so that its pin edge faces the channel and its clock pin
lies on the band of 29.7 um between the rows, where the flops are placed.

.. list-table:: Floorplan of the blocks with macros
   :header-rows: 1
   :widths: 46 18 12 12 12

   * - Block
     - Die (um)
     - Columns
     - Macros
     - Util. (%)
   * - ``g_venue_0_u_book_unit_g_bank_0_u_bank``
     - 278.3 x 373.2
     - 5
     - 20
     - 71.5
   * - ``u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank``
     - 224.6 x 373.2
     - 4
     - 16
     - 72.1
   * - ``g_venue_0_u_book_unit_u_lookup``
     - 332.0 x 373.2
     - 6
     - 24
     - 69.9

The fakeram Liberty gives the clock pin no clock tree delay. The flow's clock tree synthesis
still builds a separate tree for the macros, which made them late. ``syn/config.mk`` therefore
passes ``-no_insertion_delay``, so macros and flops share one tree, and leaf clusters of at most
10 sinks within 25 um. The clusters of 20 sinks within 50 um that the flow chose on its own left
231 ps of hold skew at the WC corner, against 88 ps with the smaller clusters. Before the macro
columns, two clock tree settings on the flow's floorplan were tried on the dzh_book bank with the
repair not run: macro clusters of one sink within 20 um found no clustering solution, and
clusters of two within 100 um with buffers every 60 um still missed hold by up to 675.6 ps.

.. list-table:: Blocks with macros, after the clock tree
   :header-rows: 1
   :widths: 22 22 28 28

   * - Block
     - Floorplan and clock tree
     - Clock latency (ps)
     - Outcome
   * - ``g_venue_0_u_book_unit_g_bank_0_u_bank`` (15,636 cells, 20 macros)
     - Flow default
     - 1,412.6 at a macro and 806.2 at a flop at WC
     - Hold missed by up to 866.1 ps at the macro inputs on 2,690 endpoints. The repair
       stopped at the 40 % budget with 11,247 hold buffers placed and 272.3 ps still missing.
   * - The same
     - Macro columns, one tree, clusters of 10 sinks within 25 um
     - 507.3 to 552.2 at the macros and 476.9 to 548.6 at the flops at WC, 317.7 to 367.0
       and 302.0 to 363.9 at BC
     - Hold missed by up to 408.2 ps on 2,084 endpoints before the repair, the worst at flops
       fed from input ports. With 5,819 hold buffers the hold slack is 86.0 ps at WC and 0.0 ps
       at BC, and the setup slack 702.3 ps and 1,460.7 ps.
   * - ``u_risk_unit_g_venue_0_u_instr_g_bank_0_u_bank`` (17,122 cells, 16 macros)
     - Flow default
     - Not measured
     - Hold missed by up to 923.4 ps at the macro inputs on 1,972 endpoints. The run was
       stopped after 2,040 repair iterations with 490.8 ps still missing.
   * - The same
     - Macro columns, one tree, clusters of 10 sinks within 25 um
     - 503.1 to 569.8 at the macros and 519.1 to 562.0 at the flops at WC, 325.4 to 363.7
       and 312.5 to 364.6 at BC
     - Hold missed by up to 442.3 ps on 1,910 endpoints before the repair, which grew the
       block from 17,686 to 31,261 cells. Hold at the macro inputs is met by 107.8 ps at WC and
       21.9 ps at BC. Setup is missed by 51.7 ps at WC from ``commit[146]`` to ``overflow`` and
       hold by 7.0 ps at BC at a flop fed from ``commit[144]``.
   * - ``g_venue_0_u_book_unit_u_lookup`` (3,405 cells, 24 macros)
     - Flow default, die of 453.9 um square
     - 663.3 to 859.9 at the macros and 695.8 to 836.3 at the flops at WC, 412.1 to 591.5
       and 448.9 to 559.6 at BC
     - Setup missed by 2,964.5 ps on 253 endpoints after the clock tree and its setup repair,
       the worst at ``host_rdata[130]``, because the macros were spread over the die. Hold
       missed by up to 3,565.6 ps on 1,293 endpoints. The repair stopped at the 40 % budget with 7,122 hold
       buffers placed and 3,374.2 ps still missing.
   * - The same
     - Macro columns, one tree, clusters of 10 sinks within 25 um
     - 507.0 to 893.0 at the macros and 471.8 to 655.5 at the flops at WC, 321.0 to 702.4
       and 296.6 to 468.3 at BC
     - Setup met after the clock tree. Hold missed by up to 752.6 ps on 1,294 endpoints, the
       worst at the macro data inputs. The repair stopped at the 40 % budget with 8,441 hold
       buffers placed and 534.9 ps still missing at a flop fed from ``key_tag[2]``.

The dzh_book hash lookup block was synthesized with
``syn/synth.py --block 'dzh_book_lookup$dzh_t2t.g_venue[0].u_book_unit.u_lookup'`` (3,405 cells,
1,735.9 ps before placement) and laid out twice with ``make pnr
PNR_UNIT=g_venue_0_u_book_unit_u_lookup NUM_CORES=2``, first on the flow's floorplan and then
with the macro columns and the clock tree settings of the banks. Both runs stopped in clock tree
synthesis. The clock latencies in the table were not written by these runs, because neither
wrote its clock tree database. They come from the same ``clock_tree_synthesis`` command repeated
in OpenROAD on each run's placed database, with parasitics estimated from placement and no
repair.

In the lookup block, one tree left the macros later than the flops, not level with them. Its leaf
buffers sit near the middle of the band, up to about 180 um from their sinks in the outer
columns, and the last wire to the clock pin of ``g_table[1]``, row 1, column 5 takes 399.5 ps at
BC. The flow's own arguments (``-sink_clustering_enable -repair_clock_nets``), repeated in the same way on
the placed database of the macro columns, reach the macros at 489.1 to 580.1 ps and the flops at
499.4 to 575.3 ps at WC. The hold skew is then 98.2 ps at WC and 88.6 ps at BC, against 440.9
and 419.0 ps with one tree. No layout has been run with these arguments.

An input port arrives 50 ps after the ideal clock edge, while the flops behind it sit about
500 ps down the clock tree at the WC corner, so nearly every input needs a hold buffer chain.
These chains make up most of the hold buffers above. In the dzh_risk bank they also lengthen
the path from the ``commit`` inputs to ``overflow``, which misses setup.

The dzh_book bank with macro columns and one tree was taken through global route with no
overflow on any layer and 2 more hold buffers, and then held 22,328 cells. On global route
parasitics it meets setup by 695.6 ps at WC and hold by 5.1 ps at BC. The detailed router left
5,985 violations after its first pass, most of them on M2, with a peak of 9,713 MB. The run was
stopped in its second pass after about 60 minutes of detailed routing, so neither block has
sign-off figures.

Logic outside the blocks
^^^^^^^^^^^^^^^^^^^^^^^^

The logic of a unit's own module, and every submodule too large to be a block, is not laid out by
the submodule blocks, but by the rest blocks below. The gate counts below come from a Yosys run without ABC that keeps the hierarchy
(``synth -noabc`` on the unit instance, ``stat`` per module), so they are generic gates, not ASAP7
cells. The ratio of ASAP7 cells to generic gates was 0.6 to 2.5 over the blocks above.

.. list-table:: Logic not covered by a block, large build
   :header-rows: 1
   :widths: 14 36 12 38

   * - Unit
     - Logic
     - Generic gates
     - Smaller size
   * - dzh_feed
     - ``u_tbl`` (dzh_feed_tbl), a block of 66,084 cells
     - 24,666
     - The 32 message types are the same in both builds. A parameter for the number of types in dzh_feed_tbl would reduce it.
   * - dzh_feed
     - The unit's own module
     - 2,710
     - Not measured in the small build.
   * - dzh_book
     - The unit's own module
     - 16,199
     - 16,178 in the small build, where only the bank depth is smaller.
   * - dzh_trig
     - The unit's own module, with the eight message contexts
     - 55,984
     - None. The unit has 65,143 cells in the large build and 64,862 in the small build.
   * - dzh_risk
     - The unit's own module
     - 7,646
     - 6,110 in the small build.
   * - dzh_risk
     - ``g_venue[*].u_instr`` (dzh_risk_instr) without its banks, two alike
     - 36,980 each
     - The same in the small build.
   * - dzh_risk
     - ``u_check`` (dzh_risk_check) without ``u_session``
     - 45,653
     - 22,637 in the small build.
   * - dzh_risk
     - ``u_check.u_session`` (dzh_risk_session)
     - 40,174
     - 10,772 in the small build, where it is a block (see Blocks).
   * - dzh_ord
     - The unit's own module
     - 28,615
     - 9,303 in the small build.
   * - dzh_ord
     - ``g_port[4]`` and ``g_port[5]`` (dzh_ord_port, order ports)
     - 45,939 each
     - 35,156 in the small build.
   * - dzh_host
     - The unit's own module and the own module of ``u_slow``
     - 3,083 and 6,276
     - 2,587 and 5,063 in the small build.

Rest blocks
^^^^^^^^^^^

The logic of a unit's own module, and of submodules that are not blocks themselves, is laid out
as a rest block. A rest block is a module synthesized with the child instances that are laid out
as blocks left out:

.. code-block:: sh

   syn/synth.py --block 'dzh_host$dzh_t2t.u_host' --cut u_axil --cut u_tbl --cut u_txi \
     --cut u_log --cut u_rej --cut u_evt --cut 'u_slow.g_port[*].u_port'
   make pnr PNR_UNIT=u_host_rest

Each ``--cut`` names a child instance by its path below the module as ``read_slang`` elaborates
it, for example ``u_evt``, ``g_bank[0].u_bank`` or ``u_slow.g_port[3].u_port``. A ``*`` stands
for any part of one instance name, so ``g_bank[*].u_bank`` cuts every bank. The run exits with 2
when a ``--cut`` matches no instance or names an instance inside another cut child. The netlist
and the report take the block name with ``_rest`` appended (``build/syn/dzh_t2t_u_host_rest``),
so a rest block never replaces the netlist of a unit instance.

The cut children are kept as black boxes while the module is flattened and are then removed.
Every net between the remaining logic and a cut child becomes a port of the rest block, an input
where the child drives it and an output where the child reads it. The port is named after the
net, with the bit range appended when it carries only part of the net (``result_tag_2_0``), and
after the child pin when the net has no name of its own. A port of the module that only cut
children drive or read is left out, because that connection lies wholly outside the rest block,
and so is a net between two cut children. An output of the module that a cut child drives and the
remaining logic reads becomes an input. The new ports take the same input and output delays as
every other port.

``cut.txt`` in the block's folder lists the instances that each ``--cut`` matched, and
``ports.txt`` every port left out or added, with the net and bits it carries. After synthesis the
output ports are checked for a driver on every bit, and a missing driver is a failure (exit 2).
The report lists the cut instances, counts the ports, and names any new input that drives no cell
and any new output with a bit tied to a constant.

.. list-table:: Rest blocks synthesized, large build
   :header-rows: 1
   :widths: 34 12 12 12 30

   * - Rest block
     - Cells
     - Port bits
     - Slack (ps)
     - Worst path
   * - ``u_host_rest``
     - 12,331
     - 3,523
     - 1,534.9
     - ``csr.rdata[928]`` to ``bus_rdata[0]``, 5 levels
   * - ``g_venue_0_u_book_unit_rest``
     - 15,239
     - 8,159
     - 1,249.2
     - ``msg.msg[685]`` to ``push_data[10]``, 13 levels
   * - ``u_ord_rest``
     - 25,261
     - 10,559
     - 497.7
     - ``sess_tcp[40]`` to ``tmpl_tcp_part[16]``, 27 levels

The shared register reader ``u_csr_read`` of dzh_host stays in the rest block. Cut, it turns the
path from its read address through the register multiplexer of dzh_host and back into a
combinational path between two ports of the rest block. The worst path of ``u_ord_rest`` runs
from an input driven by ``u_sess`` to an output read by ``u_tmpl`` without a register, so in the
unit that path also crosses two block boundaries, which no block layout signs off.

Block list
^^^^^^^^^^

``syn/pnr_blocks.txt`` lists the 76 blocks that plain ``make pnr`` lays out. Each line gives the
layout name, the build, the kind of netlist (a unit instance of ``--instance``, a submodule of
``--block`` or a rest block of ``--block`` with ``--cut``), the module, and for a rest block the
children it cuts. A unit of up to 40,000 cells is a block whole, and a larger one is split into
submodule blocks and a rest block. One block stands for other instances (``for ...`` on its line)
only where they have the same definition, the same parameter values and the same tie-offs, so the
per-port units, which take their port number as a parameter, have a block for each port.
``make pnr-check`` elaborates the large build and fails unless every unit instance is covered
exactly once, whole, by a block that stands for it, or by a rest block whose cuts are exactly the
listed blocks below it. The six AND cells of the top level that form the ``rx_sof`` taps of dzh_ts
are the only logic outside every block.

``scripts/pnr_blocks.py`` then synthesizes every netlist of the list that is missing or older than
the RTL or the synthesis scripts, runs the flow on every block whose layout is not of its present
netlist, ``PNR_JOBS`` at a time, with a log per block in ``build/pnr/blocks``, and goes on past a
block whose run stops. It ends with the sign-off table of exactly the listed blocks and exits with
a nonzero status when a block has no finished layout or misses sign-off. The list has not been run
as a whole. The blocks that meet sign-off on the current RTL and those that miss it are given in the
README (Layout of every block).

Limits
^^^^^^

* A block sees its neighbours only through the 620.6 ps input and output delays, so a path that
  crosses from one block to another, or to logic outside the blocks, is not signed off by the block
  layouts.
* Inputs that the unit ties to a constant are free inputs of a block, so a block can keep logic
  that the unit's own synthesis removes.
* The flow's macro placer has placed the dzh_host order log and slow-path port blocks, with one
  macro each, and the dzh_feed line buffer block with seven. Blocks with columns of macros are
  placed by their own scripts.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate`` synthesizes the small build with ``syn/synth.py --build small --abc fast`` into
``build/syn-small-fast``, joins the top-level netlist and the netlists of its unit instances into
``build/gate/dzh_t2t_small.v`` and simulates it with Verilator and then with Icarus, never both at
once. The netlist has no delays. The fast mapping (``syn/abc_fast.script``) is one ``&nf`` pass,
without the rounds of restructuring, buffering and sizing of the speed script. It is the default
because ABC with the speed script takes many hours on the small build (see Synthesis run time).
The fast netlists serve simulation only, because their timing is far from that of the speed
script (``g_venue_0_u_feed`` reports -48,648.4 ps).

``make gate GATE_ABC=speed`` maps with the speed script into ``build/syn-small``. An instance
without a speed netlist there is then taken from ``build/syn-small-fast``, and the script names
every such instance. With the fast mapping only the netlists of ``build/syn-small-fast`` are
joined.

Each unit is synthesized with the whole of every shared bus on its ports, such as ``csr.rdata``,
and drives the slices that belong to other units from its tie-low cell, so a top-level net can
have the real driver and several ties. Verilator keeps only one driver of such a net, whether it
is declared ``wire`` or ``wor``. In the Verilator copy every output bit that a unit ties low is
therefore driven with z instead (25,529 bits in the current netlist). Verilator resolves the z
drivers, and a net with no other driver reads 0, the value of the tie. Icarus resolves a 1 from
the real driver against a tie to X, which only adds X, so its copy keeps the ties.

``GATE_INSTANCES`` names unit instances to synthesize again, for example
``make gate GATE_INSTANCES=dzh_t2t_u_ord`` after a change to dzh_ord. The top level
is synthesized again if any source is newer than its netlist, the named instances are synthesized
again, and the netlists of the other instances are joined as they are. Their RTL must therefore be
unchanged since they were synthesized.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Simulator
     - Test
     - Passes when
   * - Verilator
     - ``gate_main_path`` of ``dv/gate/gate.tests``, the top-level testbench with
       ``+test=main_path``.
     - The test prints ``TEST PASSED``, as in ``make test``.
   * - Icarus Verilog 13
     - ``dzh_gate_reset_tb``. Every flop and RAM word starts at X. ``core_rst`` is held for
       32 core cycles and each ``rx_rst`` for 16 cycles of its receive clock, with every input
       idle.
     - In each of the 2,000 core cycles after reset, ``tx_word``, the valid, ready and response
       signals of the AXI4-Lite port, ``s_axis_txi_tready`` and the ``tvalid`` of the four
       master streams are known, and so is ``s_axil_rdata`` while ``s_axil_rvalid`` is
       asserted.

Cell models
^^^^^^^^^^^

The combinational cells are modelled from the ``function`` attributes of the TT RVT Liberty files
of the AO, OA, SIMPLE and INVBUF libraries in ``$FLOW_HOME/platforms/asap7/lib/NLDM``.
``dv/gate/cell_models.py`` writes a model of every cell kind in the netlist
(``build/gate/dzh_asap7_cells.v``, 40 kinds in the current netlist) and compares each one in
Icarus with the platform's TT Verilog model in ``$FLOW_HOME/platforms/asap7/verilog/stdcell``,
over every combination of 0, 1 and X on its inputs. ``make gate`` stops if any output differs.
The netlist is then written again with each combinational cell replaced by assigns of its
output functions (``build/gate/dzh_t2t_small_assign.v``), and Icarus simulates that copy with the
TT SEQ model of ``DFFHQx4_ASAP7_75t_R``, the only flop that synthesis uses, whose primitives carry
X. Because the two models agree on X at every input, the copy starts from X exactly as the
instance netlist would.

Verilator cannot read primitives, and its inlining step is slow on flop instances. It took 36 of
the 99 s of Verilating ``u_host`` alone (16,994 flops) and had not finished on the whole netlist
after 20 minutes. A second copy (``build/gate/dzh_t2t_small_reg.v``) therefore also writes each
flop as a register of its own, loaded on the rising edge of its clock pin.

The fakeram macros take the models in ``dv/gate/fakeram7_models.v`` in both simulators, because
the platform's models are black boxes or drive X on ``rd_out`` while ``ce_in`` is low, where
``dzh_ram_sp`` expects the read data to hold.

The Verilator build uses the flags of ``make test`` without coverage, but the model is compiled
at ``-O0``, because at ``-O1`` gcc takes about 40 s for each of the model's 300 files.

Synthesis and every Verilator and Icarus step run in their own process group.
``dv/gate/gate.py`` reports the wall time and memory peak of each step, and stops a step whose
processes together hold more than 9.5 GB (``--memory``) or a simulator build or run step that
takes more than 7,200 s (``--timeout``). ``make gate`` exits with 0 only when both simulations
pass. It fails on a stopped step, a missing tool, netlist or report, a netlist line or Liberty
function that the scripts cannot read, and a difference in the cell check. Synthesis may exit
with 1, which ``syn/synth.py`` uses for paths that miss the clock, only if it has written its
report, because Python also exits with 1 on an exception.

Results
^^^^^^^

The first run joined the netlists of ``syn/synth.py --build small`` for ``u_host`` (91,776 cells),
``u_ts_unit`` (5,642), ``u_ord`` (199,223), ``u_risk_unit`` (159,158), ``g_venue_0_u_trig``
(64,862), ``g_port_0_u_pcs_rx`` (8,900) and ``g_port_0_u_mac_rx`` (10,373), and of the fast mapping
(``syn/synth.py --build small --abc fast``) for the feed, book, the three parsers, the three TX PCS
and the RX PCS and MAC of ports 1 and 2, 998,234 cells and macros in 19 unit instances. That run
showed two registers that the RTL did not reset: ``s_axil_bresp`` in dzh_host_axil, written only
when a write is answered, and the 58-bit scrambler state in dzh_pcs_tx_gbx, loaded only from its
own output, so an X start never cleared in simulation although any start state works on the line.
Both are now reset.

The second run used the RTL with those resets and with this release's changes to dzh_risk, dzh_ord,
dzh_book and dzh_pcs_rx. ``u_host`` was synthesized again with the speed script (2,006.5 ps), and
``u_risk_unit``, ``u_ord``, ``g_venue_0_u_book_unit``, the three RX PCS and the three TX PCS with the
fast mapping. ``u_ts_unit``, ``g_venue_0_u_trig``, ``g_port_0_u_mac_rx`` and the fast netlists of
the feed, the parsers and the other MACs are from the first run, whose RTL those units share. The
joined netlist holds 1,020,610 cells and macros in 19 unit instances.

The third run used the RTL of this release before the host TX buffers of dzh_ord moved into one
RAM and before the ACK fix of the session logic, both inside ``u_ord``, synthesized whole by
``syn/synth.py --build small --abc fast --jobs 2``, so every instance has the fast mapping. The
joined netlist holds 1,076,476 cells and macros in 19 unit instances: 951,576 combinational cells
of 40 kinds, 124,844 flops and 56 macros. ``u_ord`` has 198,196 cells, ``u_risk_unit`` 180,740,
``g_venue_0_u_feed`` 173,330, ``g_venue_0_u_trig`` 117,421, ``u_host`` 93,828 and
``g_venue_0_u_book_unit`` 90,985. The cell check found no difference between the Liberty
functions and the platform's models in any of the 40 kinds. Icarus ran beside the failed
Verilator simulation, each on one of two cores. The Icarus reset test was not run again after the
Verilator copy was changed to release the ties, because that change does not touch the Icarus
copy.

The fourth run is of the current RTL. Only ``u_ord`` was synthesized again with the fast mapping
(188 s), because no other unit's RTL has changed since the third run, and the join holds
1,048,814 cells and macros in 19 unit instances. The cell check again found no difference in the
40 kinds.

The fifth run is ``make gate`` as one command on a fresh build folder, with the same RTL as the
fourth run and the fast mapping of every instance, pinned to two cores
(``taskset -c 0,1 make gate``) while other jobs used the rest of the machine. It passed in
37.5 minutes (2,248 s). The join holds 1,048,829 cells and macros in 19 unit instances:
929,709 combinational cells of 40 kinds, 119,062 flops and 58 macros. ``g_venue_0_u_feed`` has
173,345 cells, 15 more than the netlist that the third and fourth runs joined, although the RTL
of the feed and of the packages has not changed since before the third run. Every other instance
has the cell count of the fourth run. The cell check found no difference in the 40 kinds.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Run
     - Result
     - Time and memory
   * - Icarus, first run, ``dv/gate/gate.py --no-synth``
     - Failed. 3,999 unknown outputs in 2,000 cycles: ``s_axil_bresp`` in every cycle and
       ``tx_word`` from the second cycle on. Every other checked output was known.
     - Compile 189 s, run 1,099 s, peak 9.75 GB (the compile)
   * - Icarus, second run, ``dv/gate/gate.py --no-synth --only icarus``
     - Passes. Every checked output is known in each of the 2,000 cycles after reset.
     - Compile 204 s, run 862 s, peak 10.0 GB
   * - Verilator, second run, the cell instances with the platform's models
     - Not run. The build was stopped during Verilation after 11 minutes at 9.3 GB, so the
       test never started.
     - Stopped to keep within the memory of the shared machine
   * - Verilator, third run, the combinational cells as assigns and the flops as instances
     - Not run. Verilation was stopped after 22.8 minutes, still in the inlining step.
     - Stopped at 6.6 GB, with the peak of the run at 6.8 GB
   * - Verilator, third run, the flops as registers and the top-level nets as plain wires
     - Failed. ``ERROR @33006 book sweep: 2080 reads 00000000 after 2000 polls``. Verilator
       reported 2,856 ``MULTIDRIVEN`` warnings on the top-level ``csr.rdata`` bits, which every
       unit but the owner ties low. The simulation was stopped after 21 minutes.
     - Verilation 680 s (peak 8.39 GB), compile 23 minutes with 25 model files at ``-O1`` and
       the rest at ``-O0`` (peak 2.14 GB at ``-O0``), simulation 74 MB
   * - Verilator, third run, ``dv/gate/gate.py --no-synth --only verilator``
     - Passes. ``gate_main_path`` prints ``TEST PASSED`` after 46 us of simulated time, with one
       order sent and accepted and 14,821 words generated per port, as in the RTL run.
     - Verilation 567 s (peak 8.40 GB), compile 490 s (peak 2.18 GB), simulation 177 s
       (peak 0.10 GB)
   * - Icarus, third run, the Icarus step of ``dv/gate/gate.py`` on the join with plain wires
     - Passes. Every checked output is known in each of the 2,000 cycles after reset.
     - Compile 252 s (peak 6.86 GB), run 485 s (peak 2.09 GB)
   * - Verilator, fourth run, ``dv/gate/gate.py --abc fast --instance dzh_t2t_u_ord``
     - Passes, as in the third run.
     - Verilation 666 s (peak 8.20 GB), compile 286 s (peak 2.46 GB), simulation 103 s
   * - Icarus, fourth run, the same command
     - Passes. Every checked output is known in each of the 2,000 cycles after reset.
     - Compile 104 s (peak 6.70 GB), run 236 s (peak 2.04 GB)
   * - Synthesis, fifth run, ``make gate``
     - Completes. Paths miss the clock, as expected of the fast mapping.
     - 458 s (peak 3.07 GB)
   * - Join, cell check and the two copies, fifth run
     - No difference between the Liberty functions and the platform's models.
     - 31 s (peak 0.34 GB)
   * - Verilator, fifth run
     - Passes. ``gate_main_path`` prints ``TEST PASSED`` after 46 us of simulated time, with one
       order sent and accepted.
     - Verilation 566 s (peak 8.21 GB), compile 602 s (peak 2.14 GB), simulation 183 s
       (peak 0.08 GB)
   * - Icarus, fifth run
     - Passes. Every checked output is known in each of the 2,000 cycles after reset.
     - Compile 123 s (peak 6.67 GB), run 285 s (peak 2.04 GB)

Synthesis run time
^^^^^^^^^^^^^^^^^^

ABC takes 70 to 80 % of the CPU time of every large instance, and the speed script's five rounds
of mapping with buffering and sizing grow faster than the gate count. On the shared machine
(load average 16 to 22 on 8 cores) each ABC process got about a quarter of a core, so the wall
time was three to four times the CPU time.

.. list-table:: Speed script, small build
   :header-rows: 1
   :widths: 30 18 18 16 18

   * - Instance
     - Gates into ABC
     - ABC CPU time (s)
     - Run (s)
     - Peak memory (MB)
   * - ``u_risk_unit``
     - 120,408
     - 1,076
     - 4,401
     - 648
   * - ``u_ord``
     - 121,233
     - 558
     - 2,470
     - 709
   * - ``g_venue_0_u_trig``
     - 78,485
     - 267
     - 1,237
     - 326
   * - ``u_host``
     - 58,408
     - 201
     - 642
     - 355

On the large build, ``make synth-risk`` on the current RTL (268,953 gates into ABC) took 86.9
minutes, 67.5 of them in ABC, and 3,885 s of CPU time, with a peak of 1,356 MB, at a load average
of 13 to 16.

The speed-script run of ``g_port_0_u_parser`` (26,312 gates into ABC) was stopped after 18
minutes of wall time in ABC. The fast mapping of the remaining twelve instances took 78 to 498 s each
(``g_venue_0_u_feed``, 104,648 gates into ABC, was the longest).

For the third gate-level run, the fast mapping of the whole small build
(``syn/synth.py --build small --abc fast --jobs 2``) took 1,279 s of wall time, with a peak of
3.0 GB in the timing of the whole design. ``u_ord`` alone
(``syn/synth.py --build small --abc fast --instance dzh_t2t_u_ord``) took 264 s: 14 s for the top
level, 211 s in Yosys and 38 s in OpenSTA, with a peak of 867 MB, and gave the same netlist.
Joining the netlists, checking the cell models and writing the two copies takes a further 77 s.
