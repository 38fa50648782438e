Trinidad-NTB synthesis and timing
=================================

We synthesize ``tnb_top`` at full size for ASAP7 with the stock OpenROAD flow and time it at the slow corner before any placement. The aim at this stage is to find long paths early, unit by unit, while the RTL can still change cheaply. Every unit is in ``tnb_top`` now, containment and messages included.

Flow
----

``make synth`` runs the flow's own Makefile from ``$FLOW_HOME`` with ``syn/config.mk`` as the design configuration and ``build/syn`` as the run folder. Yosys reads the sources of ``rtl/tnb.f`` through slang with ``TNB_ASAP7_MACROS`` defined, so the RAM wrappers map onto the platform macros. Synthesis is flat. Flattening keeps the instance path in every register name (``u_egr_a.u_credit.data_sum_r[9]``), which is what the timing report uses to group paths by unit. OpenROAD then loads the netlist with both corners and its OpenSTA runs the setup analysis at the slow corner (``WC``).

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL is SystemVerilog with packages and structs
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the flow maps with its own abc call after the generic passes
   * - ``ADDER_MAP_FILE``
     - empty
     - full adders are not extracted, and adders take the flow's carry-lookahead mapping
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - synthesis maps at the slow corner, and both corners are loaded for timing
   * - ``ADDITIONAL_LIBS``, ``ADDITIONAL_LEFS``
     - ``fakeram7_256x32``, ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeregfile_128x64``
     - the macro shapes the RAM wrappers use, ``fakeram7_64x256`` at the reduced size of ``tnb_npt``
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - macros are small, so a narrow halo is enough
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout
   * - ``TMPDIR``
     - ``/tmp``
     - abc hangs with a long temporary path

Constraints
-----------

The clock ``i_clk`` has a period of 1,739 ps (575 MHz). Every other port has its delays on ``i_clk`` with a reference pin, the clock pin of the unit's first flop by name. Beyond the clock arrival at that pin every port has a maximum input or output delay of 378 ps and a minimum of -30 ps.

- Both PCIe controllers run on ``i_clk``, and their transaction-layer flops hang on the same clock tree as the bridge's own. At the top level that tree is balanced over every unit and both controllers, so a port of a unit is launched or captured at about the time the unit's own flops are clocked, at each corner.
- OpenSTA propagates the clock to the reference pin at each corner separately once the tree is built, so the port delays follow the unit's own insertion delay at the slow and at the fast corner. Before clock tree synthesis the clock is ideal and the reference pin sees it at 0.
- Two flops of the design are taken to be clocked at most 60 ps (``port_skew``) apart. That is the largest spread between the earliest and the latest flop of one unit at one corner in the table below (59.6 ps, ``tnb_cfg`` at WC). A path between two units crosses an output of one and an input of the other, so each port takes half of the skew. The maximum delays add 30 ps and the minimum delays are -30 ps, so a port path is launched 30 ps late and captured 30 ps early for setup, and the reverse for hold. A feed-through from an input to an output has to take 60 ps at the fast corner.
- 20 % of the period (348 ps) covers the controller's clock-to-output or setup time and the wiring to the bridge.
- ``i_rst_n`` has a false path. The synchronous reset reaches every control flop, the RAM write enables and the port handshake gates, and its net is buffered for that load only at placement. ``make pnr`` lifts this exception from the floorplan SDC on, so the reset is timed from placement onward.

The insertion delays below, from which ``port_skew`` was taken, were read by ``make pnr-latency`` (``report_clock_latency`` of OpenSTA) on the result of each unit's clock tree synthesis stage, ``make pnr-unit-<unit> PNR_STAGE=cts``, on the RTL of commit 86bc774. Those runs had a provisional latency of 150 to 230 ps in the SDC. ``tnb_cont`` stopped at the flow's limit of added hold buffers in that stage, so its figure comes from a run with the raised limit of ``syn/pnr_hold.tcl``. ``tnb_ord`` and ``tnb_npt`` were past the cell limit at this commit and have no figure.

.. list-table::
   :header-rows: 1

   * - unit
     - corner
     - earliest sink (ps)
     - latest sink (ps)
   * - ``tnb_rx``
     - WC
     - 199.9
     - 235.0
   * - ``tnb_rx``
     - BC
     - 126.4
     - 152.4
   * - ``tnb_xlat``
     - WC
     - 181.0
     - 235.4
   * - ``tnb_xlat``
     - BC
     - 116.5
     - 162.2
   * - ``tnb_egr``
     - WC
     - 219.0
     - 271.3
   * - ``tnb_egr``
     - BC
     - 140.9
     - 186.9
   * - ``tnb_cfg``
     - WC
     - 264.9
     - 324.5
   * - ``tnb_cfg``
     - BC
     - 176.8
     - 225.0
   * - ``tnb_msg``
     - WC
     - 264.2
     - 303.6
   * - ``tnb_msg``
     - BC
     - 174.5
     - 208.0
   * - ``tnb_cont``
     - WC
     - 143.7
     - 159.6
   * - ``tnb_cont``
     - BC
     - 73.3
     - 81.3

The spread within one unit at one corner is 8.0 ps (``tnb_cont`` at BC) to 59.6 ps (``tnb_cfg`` at WC), and the units' trees differ from each other by up to 181 ps at WC. A tree built for the whole design would add buffers ahead of the short trees to balance them, so at the top level the units' flops would not keep those differences.

Results
-------

All figures in this section were measured on the RTL of commit cce739c, whose synthesized logic is that of this release (later commits add an elaboration check and tests): the flow's synthesis step as ``make synth`` runs it, then ``make synth-timing`` on its netlist. Timing is at the slow corner with an ideal clock and no wire parasitics, so every slack here is optimistic.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, macros included
     - 700,744
   * - macros
     - 42 (8 ``fakeram7_256x32``, 16 ``fakeram7_256x256``, 18 ``fakeregfile_128x64``)
   * - area
     - 142,873.6 µm², of which 51,735.4 µm² are macros
   * - worst setup slack
     - 195.1 ps
   * - failing endpoints
     - 0
   * - every endpoint constrained with the reset cut lifted
     - yes
   * - run time
     - 5,520 s of CPU time for the flow's synthesis step, nearly all in abc, and 270 s of wall clock for the timing. The synthesis step's wall clock (7,061 s) is not a measure, because abc was held for about 20 minutes while a layout needed the memory and shared the machine with two layouts for the rest.

No path fails. The worst path of each unit is listed below, with the start and end from the report. 148 registers came out of synthesis without a name, and the report attributes each to the unit of the worst endpoint it drives.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - cells
     - start and end
   * - ``u_npt_ab``
     - 195.1
     - 27
     - ``u_ord_ab.pld_rd_ptr_r[1]`` to ``u_npt_ab.u_tags.due_slot_r[500]``
   * - ``u_npt_ba``
     - 231.4
     - 29
     - ``u_ord_ba.pld_rd_ptr_r[1]`` to ``u_npt_ba.u_tags.wheel_r[100]``
   * - ``u_cfg_b``
     - 337.2
     - 23
     - ``u_rx_b.u_output.pipe_valid_r[2]`` to ``u_cfg_b.u_regs.counter_r[2][17]``
   * - ``u_egr_a``
     - 362.3
     - 27
     - ``u_ord_ba.pld_rd_ptr_r[1]`` to ``u_egr_a.u_credit.hdr_cons_r[23]``
   * - ``u_cfg_a``
     - 368.9
     - 24
     - ``u_rx_a.u_output.pipe_last_r[2]`` to ``u_cfg_a.u_regs.counter_r[0][18]``
   * - ``u_ord_ab``
     - 369.0
     - 24
     - ``u_ord_ab.pld_rd_ptr_r[1]`` to ``u_ord_ab.pld_rd_ptr_r[0]``
   * - ``u_ord_ba``
     - 389.9
     - 27
     - a register without a name to ``u_ord_ba.o_p_hdr_free[0]``
   * - ``u_egr_b``
     - 411.6
     - 25
     - ``u_ord_ab.pld_rd_ptr_r[1]`` to ``u_egr_b.u_credit.hdr_cons_r[35]``
   * - ``u_msg_a``
     - 430.4
     - 26
     - a register without a name to ``u_msg_a.spad_r[14][19]``
   * - ``u_msg_b``
     - 517.0
     - 24
     - a register without a name to ``u_msg_b.spad_r[4][29]``
   * - ``u_rx_b``
     - 540.2
     - 24
     - ``u_cont.func_reset_r[1]`` to ``u_rx_b.u_output.u_grant.np_free_r[5]``
   * - ``u_rx_a``
     - 543.8
     - 26
     - ``u_cont.link_reset_r[0]`` to ``u_rx_a.u_output.u_grant.loc_free_r[5]``
   * - ``u_xlat_a``
     - 624.1
     - 26
     - ``u_rx_a.u_route.s2_dw0[31]`` to ``u_xlat_a.flop_rdata_r[0]``
   * - ``u_xlat_b``
     - 682.3
     - 24
     - ``u_rx_b.u_route.s2_dw0[31]`` to ``u_xlat_b.flop_rdata_r[32]``
   * - ``u_cont``
     - 724.6
     - 17
     - ``u_cont.drop_r[1]`` to ``u_cont.o_dropped[0]``
   * - top-level registers
     - 828.7
     - 19
     - two registers without a name
   * - ``outputs``
     - 866.6
     - 4
     - ``i_b_hot_reset`` to ``o_b_rx_tready``

The worst paths run from the payload read pointer of ``tnb_ord`` into the tag tracker. The worst and deepest path from an input port runs from ``i_a_hot_reset`` into the data credit sums of ``tnb_egr`` (23 cells, 407.1 ps of slack), out of 10,572 endpoints that inputs reach. The link-up and reset inputs of the ports reach far into the units because the function reset gates their state. The early event of ``tnb_cont`` (``o_event_early``) into the grant block of both egress arbiters is not among the worst paths of ``u_egr_a`` or ``u_egr_b``, so it has at least 362.3 ps here.

Caveats
-------

- There are no wire parasitics before placement. The deepest paths have about 20 cells, and wire delay on the 512-bit buses will take part of the margin.
- With the reset cut lifted, every endpoint is constrained, and ``make synth`` fails if that stops being true.
- The fast-corner libraries of the platform differ from the slow ones on the XOR and half-adder arcs, and the single-corner macro libraries are read only once for both corners. Both give warnings when the corners are loaded. Only the slow corner is used here.
- ``make synth`` analyzes neither hold nor the fast corner, and power was not analyzed. Layout and the gate-level checks below cover the units.

Layout
------

``make pnr`` lays out every unit named in ``PNR_DESIGNS``, by default the eight units (``tnb_rx``, ``tnb_xlat``, ``tnb_ord``, ``tnb_npt``, ``tnb_cfg``, ``tnb_egr``, ``tnb_cont`` and ``tnb_msg``) with ``tnb_npt`` replaced by its four pieces (Sizes of the units). Each unit is synthesized on its own and taken through the flow's finish stage with the configuration and SDC of ``make synth``, so its ports get the same reference flop rule, skew and 20 % budget. The full design is far past what lays out within the memory here, so layout is by unit. A unit that has more than 40,000 cells after synthesis (``PNR_CELL_LIMIT``) is laid out only at the reduced size that ``PNR_PARAMS_<unit>`` sets through its parameters, which reach the flow as ``VERILOG_TOP_PARAMS``. A unit that is still past the limit at that size is laid out by its submodules, which ``PNR_DESIGNS`` names in its place, each synthesized alone with its own ``PNR_PARAMS_<module>``. ``make pnr-unit-<unit> PNR_STAGE=synth`` stops after synthesis and prints the cell count. A unit that fails does not stop the others. The table of figures follows the last unit, and ``make pnr`` fails when a unit has no figures or misses one of the limits below.

- Every net is routed and the detailed router reports no violation.
- No setup or hold slack is negative at the slow (``WC``) or the fast (``BC``) corner, with the parasitics that OpenRCX extracts in the finish stage and a propagated clock.
- A path from ``i_rst_n`` is timed.
- The unit was timed with the ``port_skew`` that ``syn/constraint.sdc`` has now.

The target adds three things to the stock flow, the last two through the flow's own hooks:

- After floorplan the target appends ``unset_path_exceptions -setup -hold -from [get_ports {i_rst_n}]`` to the floorplan SDC, which the placement stages read. The SDC written after clock tree synthesis (``4_cts.sdc``) no longer has the false path, so the reset is timed from placement on.
- The flow repairs hold after clock tree synthesis and again after global routing, at both corners at once, and stops with an error (``RSZ-0060``) at 20 % added buffers. ``syn/pnr_hold.tcl`` (``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``) raises that limit to the tool's maximum of 100 %. Every input that reaches a flop directly and every output that comes straight from one is padded for the skew, and ``tnb_egr`` took 6,347 hold buffers (10.6 % of its area) in its clock tree synthesis stage. The platform's hold cells (``HB1xp67`` to ``HB4xp67``) stay out of use, as the platform sets. Note that the flow makes global routing depend on the ``PRE_GLOBAL_ROUTE_TCL`` file, so a change to ``syn/pnr_hold.tcl`` routes every finished unit again.
- ``syn/pnr_timing.tcl`` (``POST_FINAL_REPORT_TCL``) writes the worst setup and hold slack of each corner over both clocks, the number of failing endpoints, the reset check, the skew and reference flop of the port delays in force and the routing check to ``tnb_pnr_timing.txt``, and the worst paths to ``tnb_pnr_paths.rpt``. The flow's own finish report gives the worst slack over both corners only.

Every unit but two takes the floorplan of the stock flow at 40 % utilization. ``tnb_cont`` takes 20 %, because hold repair adds about three buffers for each cell of its logic. ``tnb_npt_buf`` has a floorplan of its own, because its eight ``fakeram7_64x256`` macros carry all 512 data pins on one edge. The flow's macro placer put them with pin edges facing each other across the 4 µm of two halos, and global routing overflowed there, on the read data nets of the banks. ``syn/pnr_macros.tcl`` (``MACRO_PLACEMENT_TCL``) places tile 0 of every bank in a column at the left edge of the core, mirrored so that its pins face right, and tile 1 in a column at the right edge, with the banks spaced evenly up the core. The die is fixed at 180 by 222 µm, a halo of 10 µm on the pin side keeps cells off the pins, and ``PLACE_PINS_ARGS`` puts the ports on the top and bottom edges between the columns.

``make pnr-latency`` reads the clock tree insertion delay of every unit in ``PNR_DESIGNS`` whose clock tree synthesis has run (``make pnr-unit-<unit> PNR_STAGE=cts`` stops there), at both corners, with the earliest and the latest sink. ``syn/pnr_report.py`` (``make pnr-report``) reads the flow's metrics (``6_report.json``), ``tnb_pnr_timing.txt``, the router's violation report (``5_route_drc.rpt``) and its log, and prints one row per unit. It fails on a missing report or a line it cannot parse, when the router's log and report disagree on the number of violations, and when a unit was timed with another ``port_skew`` than the SDC's. ``make pnr-timing`` runs the timing script again on units whose finish stage has already run, with the port delays that ``syn/constraint.sdc`` sets at that time.

Layout results
^^^^^^^^^^^^^^

Under the current SDC the units below were laid out, each by ``make pnr-unit-<unit>`` on a clone of the commit named and read back with ``make pnr-report``. The RTL of every unit in the table is that of this release (for ``tnb_msg`` but for an elaboration check added after cce739c). ``tnb_cfg`` and ``tnb_msg`` were laid out again after the change of the message register read, and the other units were not run again, because neither their RTL nor their settings in ``syn/config.mk`` changed since the commits named. Cells exclude fillers, and the buffers are those the flow's timing repair added. Slack is in ps at the 1,739 ps clock, with OpenRCX parasitics and a propagated clock.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - cells
     - buffers
     - area (µm²)
     - utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - reset path
     - routed
     - router violations
   * - ``tnb_rx``
     - 9929257
     - 18,749
     - 5,752
     - 2,716.7
     - 48.0 %
     - 209.6
     - 56.1
     - 737.8
     - 14.9
     - timed
     - yes
     - 0
   * - ``tnb_xlat``
     - d1de6ae
     - 10,887
     - 908
     - 2,737.0
     - 39.8 %
     - 276.4
     - 78.1
     - 857.6
     - 12.0
     - timed
     - yes
     - 0
   * - ``tnb_cfg``
     - cce739c
     - 31,802
     - 2,697
     - 4,253.4
     - 41.9 %
     - 294.3
     - 64.3
     - 768.2
     - 14.1
     - timed
     - yes
     - 0
   * - ``tnb_egr``
     - ff9717c
     - 34,618
     - 7,509
     - 4,663.0
     - 46.1 %
     - 190.7
     - 58.5
     - 620.7
     - 10.1
     - timed
     - yes
     - 0
   * - ``tnb_ord``, reduced
     - 9929257
     - 40,265
     - 7,957
     - 7,234.0
     - 44.1 %
     - 231.3
     - 71.8
     - 835.5
     - 16.5
     - timed
     - yes
     - 0
   * - ``tnb_msg``
     - cce739c
     - 32,174
     - 1,992
     - 4,246.5
     - 39.4 %
     - 284.3
     - 78.4
     - 795.4
     - 18.3
     - timed
     - yes
     - 0
   * - ``tnb_npt_tags``
     - ff9717c
     - 9,955
     - 1,125
     - 1,202.5
     - 43.6 %
     - 35.2
     - 60.1
     - 744.1
     - 12.7
     - timed
     - yes
     - 0
   * - ``tnb_npt_emit``
     - ff9717c
     - 12,671
     - 1,181
     - 1,753.2
     - 42.6 %
     - 197.0
     - 72.7
     - 628.5
     - 14.6
     - timed
     - yes
     - 0
   * - ``tnb_npt_emit_data``
     - ff9717c
     - 32,677
     - 4,427
     - 4,654.7
     - 43.4 %
     - 383.5
     - 73.3
     - 816.0
     - 20.6
     - timed
     - yes
     - 0
   * - ``tnb_npt_buf``
     - bbcafd5
     - 21,426
     - 5,942
     - 14,806.6
     - 38.7 %
     - 311.7
     - 29.1
     - 747.5
     - 4.0
     - timed
     - yes
     - 0
   * - ``tnb_cont``
     - 6432fd5
     - 4,106
     - 1,177
     - 573.6
     - 24.9 %
     - 603.5
     - 61.8
     - 812.5
     - 14.9
     - timed
     - yes
     - 0

- ``tnb_rx`` (13,456 cells after synthesis) found 872 endpoints failing hold in clock tree synthesis and 2,963 hold buffers mended them. Detailed routing took 26 minutes and 6.1 GB.
- ``tnb_xlat`` (11,253 cells after synthesis) found 216 endpoints failing hold in clock tree synthesis and 321 hold buffers mended them. Detailed routing took 45 minutes and 6.7 GB.
- ``tnb_cfg`` (30,442 cells after synthesis) found 501 endpoints failing hold in clock tree synthesis and 800 hold buffers mended them. Detailed routing took 80 minutes and 9.9 GB, beside another layout.
- ``tnb_egr`` (27,764 cells after synthesis) found 2,393 endpoints failing hold in clock tree synthesis, mended by 3,591 hold buffers, and 459 more after global routing, mended by 457. Detailed routing took 58 minutes and 10.5 GB.
- The reduced ``tnb_ord`` (32,656 cells after synthesis) found 4,239 endpoints failing hold in clock tree synthesis, mended by 5,479 hold buffers, and 49 more after global routing, mended by 48. Its RTL at 9929257 differs from this release only in assertions. Detailed routing took 66 minutes and 12.8 GB.
- ``tnb_msg`` (34,097 cells after synthesis) found 129 endpoints failing hold in clock tree synthesis, mended by 201 hold buffers. The BAR0 DW index ``i_reg_read_dw`` reaches only the registered read decode, and the read multiplexer to ``o_reg_rdata`` starts from flops, so neither path runs from port to port. Detailed routing took 105 minutes and 11.0 GB, beside another layout.
- ``tnb_npt_tags`` (8,799 cells after synthesis) found 318 endpoints failing hold in clock tree synthesis, mended by 540 hold buffers. Its worst setup path at WC runs from the input ``i_cpl_hdr`` to the due slots (+35.2 ps). Detailed routing took 13 minutes and 3.5 GB.
- ``tnb_npt_emit`` (11,695 cells after synthesis) found 261 endpoints failing hold in clock tree synthesis, mended by 580 hold buffers. Detailed routing took 18 minutes and 4.5 GB.
- ``tnb_npt_emit_data`` (29,262 cells after synthesis) found 561 endpoints failing hold in clock tree synthesis, mended by 2,300 hold buffers. Detailed routing took 57 minutes and 10.6 GB.
- ``tnb_npt_buf`` (13,560 cells after synthesis, eight macros) takes the floorplan of Layout. It found 516 endpoints failing hold in clock tree synthesis, mended by 1,490 hold buffers, and 513 more after global routing, mended by 1,183. Its area includes the 12,448.8 µm² of the macros. Global routing ended with no overflow, and detailed routing took 52 minutes and 15.4 GB, the most of any unit for its size, so it is best run alone. Its run was a clone of d0ec6ab with the ``syn/config.mk`` and ``syn/pnr_macros.tcl`` of bbcafd5, the same RTL.
- ``tnb_cont`` (2,638 cells after synthesis) needed 662 hold buffers (9.2 %), and its worst setup path runs from ``i_a_stall`` to ``o_event_early`` with 603.5 ps. Detailed routing took 13 minutes and 2.3 GB.


Sizes of the units
^^^^^^^^^^^^^^^^^^

The cell counts below come from the synthesis step of ``make pnr-unit-<unit>``, for each unit alone at full size, on the commit named. ``tnb_ord`` and ``tnb_npt`` are past the limit at full size, and their figures are from commit 4afeb6f.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - cells after synthesis
     - macros
     - laid out
   * - ``tnb_rx``
     - 9929257
     - 13,456
     - 0
     - yes
   * - ``tnb_xlat``
     - 86bc774
     - 11,253
     - 4 ``fakeram7_256x32``
     - yes
   * - ``tnb_ord``
     - 4afeb6f
     - 65,914
     - 8 ``fakeregfile_128x64``
     - only at a reduced size
   * - ``tnb_npt``
     - 4afeb6f
     - 167,804
     - 8 ``fakeram7_256x256``, 1 ``fakeregfile_128x64``
     - only at a reduced size, in four pieces
   * - ``tnb_cfg``
     - cce739c
     - 30,442
     - 0
     - yes
   * - ``tnb_egr``
     - ff9717c
     - 27,764
     - 0
     - yes
   * - ``tnb_cont``
     - 6432fd5
     - 2,638
     - 0
     - yes
   * - ``tnb_msg``
     - cce739c
     - 34,097
     - 0
     - yes

Most of the flops of ``tnb_ord`` at full size are queue entries (4,064 in the NP queue of 32, 2,912 in the posted header FIFO of 32, 2,304 in the completion queue of 128), and the rest of its cells are the selection logic of those queues. In ``tnb_npt`` the per-tag state of 128 tags and the emission's 8-line payload FIFO hold most of the 19,571 flops. Since commit c47fb29 both sizes are parameters of the units, passed down from ``tnb_top`` with the package values as defaults, and ``syn/synth.mk`` sets the reduced sizes of layout:

- ``PNR_PARAMS_tnb_ord``: ``P_HDR_DEPTH`` 16, ``NP_DEPTH`` 16, ``CPL_DEPTH`` 32 and ``ARRIVAL_W`` 6.
- ``PNR_PARAMS_tnb_npt``: ``TAGS`` 8, ``TAG_W`` 3 and ``SHORT_TAGS`` 2, the fewest tags that ``tnb_npt`` takes.
- ``PNR_PARAMS_tnb_npt_tags``, ``PNR_PARAMS_tnb_npt_buf``, ``PNR_PARAMS_tnb_npt_emit`` and ``PNR_PARAMS_tnb_npt_emit_data``: the parameters that ``tnb_npt`` passes each piece at eight tags. The payload depth of 8 lines that it passes the last two is their default.

The figures below, at these sizes, were measured with ``make pnr-unit-<module> PNR_STAGE=synth``, for ``tnb_ord`` on the RTL of commit 9929257 (in the synthesis step of its layout run) and for ``tnb_npt`` and its submodules on the current RTL. The parameters of a submodule are those it takes from ``tnb_npt`` at eight tags, and a module without parameters has its only size. Flops are the ``DFF`` cells of ``synth_stat.txt``, and the cells include the macros.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - cells after synthesis
     - flops
     - macros
     - laid out
   * - ``tnb_ord``
     - ``PNR_PARAMS_tnb_ord``
     - 32,656
     - 5,586
     - 8 ``fakeregfile_128x64``
     - whole
   * - ``tnb_npt``
     - ``PNR_PARAMS_tnb_npt``
     - 65,106
     - 9,888
     - 8 ``fakeram7_64x256``
     - in four pieces
   * - ``tnb_npt_tags``
     - ``TAGS`` 8, ``TAG_W`` 3, ``SHORT_TAGS`` 2
     - 8,799
     - 991
     - 0
     - as a piece
   * - ``tnb_npt_reads``
     - ``TAGS`` 8, ``TAG_W`` 3
     - 2,437
     - 323
     - 0
     - in ``tnb_npt_tags``
   * - ``tnb_npt_wheel``
     - none
     - 1,243
     - 189
     - 0
     - in ``tnb_npt_tags``
   * - ``tnb_npt_buf``
     - ``TAGS`` 8, ``TAG_W`` 3
     - 13,560
     - 1,550
     - 8 ``fakeram7_64x256``
     - as a piece
   * - ``tnb_npt_emit``
     - ``TAGS`` 8, ``TAG_W`` 3, ``PLD_DEPTH`` 8
     - 11,695
     - 2,187
     - 0
     - as a piece
   * - ``tnb_npt_emit_take``
     - ``TAGS`` 8, ``TAG_W`` 3
     - 1,126
     - 189
     - 0
     - in ``tnb_npt_emit``
   * - ``tnb_npt_emit_cpl``
     - none
     - 755
     - 111
     - 0
     - in ``tnb_npt_emit``
   * - ``tnb_npt_emit_heads``
     - ``TAGS`` 8, ``TAG_W`` 3, ``HEADS`` 16
     - 1,594
     - 279
     - 0
     - in ``tnb_npt_emit``
   * - ``tnb_npt_emit_data``
     - ``TAGS`` 8, ``TAG_W`` 3, ``PLD_DEPTH`` 8
     - 29,262
     - 5,196
     - 0
     - as a piece

``tnb_ord`` fits under the limit at its reduced size and is laid out whole. ``tnb_npt`` does not, even at eight tags, so it is laid out in four pieces, its submodules ``tnb_npt_tags``, ``tnb_npt_buf``, ``tnb_npt_emit`` and ``tnb_npt_emit_data``. Together they have 63,316 cells and 9,924 flops, and the largest, ``tnb_npt_emit_data``, is 10,738 cells under the limit. Only the top level of ``tnb_npt`` belongs to no piece: the registered idle output (one flop behind an AND of four terms) and the three gates that qualify the event with the failed side for the emission. Paths between the pieces cross their ports in layout, so there they are timed against the port delays of the SDC, as paths between units are. Only ``make synth`` times them whole.

The payload datapath ``tnb_npt_emit_data`` does not shrink with the tags, and inside the emission it kept ``tnb_npt_emit`` past the limit at every legal size (42,719 cells at eight tags on commit d070777). It is therefore a sibling of the emission under ``tnb_npt``, and takes its commands and the links of the line walk through ports. The walk's link lookup leaves ``tnb_npt_emit_data`` from a flop, passes the link mux of ``tnb_npt_emit`` and comes back in the same cycle, so in layout ``tnb_npt_emit`` has a path from input to output port there. Yosys proved that the move left the ports of ``tnb_npt`` unchanged, at the default size (all 51,363 equivalence points) and at ``PNR_PARAMS_tnb_npt`` (all 28,459), with ``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct -seq 2`` and ``equiv_status -assert`` on the flattened ``read_slang`` netlists of the RTL before and after the move, with the RAM macros kept as black boxes matched by instance name and the moved registers given their new names.

Gate-level checks
-----------------

``make gate-x`` starts the netlist of each unit from X in Icarus Verilog, with the platform's cell models (``*RVT*.v`` and ``empty.v``) and the macro models of ``dv/gate/tnb_gate_macros.v``, which read like the RAM wrappers' own models. ``dv/gate/x_reset.py`` writes the testbench from the netlist's port list. The reset is asserted for 32 cycles. The link-up inputs rise 4 cycles after the reset is released, and the reset indications that ``tnb_cont`` gives a unit are driven as it drives them after a global reset (below). Every other input apart from the clock is held at 0. From the last cycle of reset on, for 128 cycles, every control output is sampled at the falling clock edge, and the check fails on any X or Z bit. On the full netlist the check also fails unless RX ready and the grant of both sides go high in that time, which shows that both sides left their function reset. The control outputs are picked by name: the valids, readies, grants, stream ends and interrupts, the pops, frees, releases and other strobes toward the neighbouring units, and the reset, event and idle outputs of containment. A field that travels with a valid is data, such as a window index, byte enables, the tag and kind of a release or commit, or an output whose name with ``_valid`` added is also an output. The list of each unit is written next to its testbench (``control_outputs.txt``). ``GATE_STAGE=synth`` takes the netlist of the synthesis step (``1_2_yosys.v``) in place of the routed one (``6_final.v``), and ``make gate-x-top`` checks the full netlist of ``make synth`` in the same way.

``tnb_cont`` holds the function and link reset of both sides high through the global reset. It registers the link state and then the resets, so both fall together 2 cycles after the link-up inputs rise, 6 cycles after the reset is released. Its event, fail, epoch and containment outputs stay low, because no event can occur before a link has been up. The testbench of each unit holds the inputs below high from the start, releases them together after the sixth rising edge that follows the reset, and holds every other reset indication low. The microsecond tick of ``tnb_egr`` is held low as well, since the first tick of ``tnb_cont`` comes 575 cycles after reset, past the checked cycles.

.. list-table::
   :header-rows: 1

   * - unit
     - inputs held high through reset and 6 cycles after it
   * - ``tnb_rx``
     - ``i_func_reset``, ``i_link_reset``
   * - ``tnb_xlat``
     - ``i_func_reset``
   * - ``tnb_cfg``
     - ``i_func_reset``, ``i_cont_status[5:4]`` (the function reset bits of ``CONT_STATUS``)
   * - ``tnb_egr``
     - ``i_func_reset``, ``i_link_reset``
   * - ``tnb_msg``
     - ``i_func_reset``
   * - ``tnb_ord``, ``tnb_npt`` and its pieces
     - none (their event and fail inputs stay low)

The list is kept in ``dv/gate/x_reset.py``, and a unit missing from it, or a listed input missing from the netlist, fails the check. On ``tnb_cont`` itself the check also compares ``o_a_func_reset``, ``o_b_func_reset``, ``o_a_link_reset`` and ``o_b_link_reset`` with this schedule, and ``o_event``, ``o_event_early``, ``o_fail``, ``o_fail_link``, ``o_fail_stall``, ``o_epoch`` and ``o_contained`` with 0, so a change of its reset latency fails ``make gate-x``.

The results below were measured with ``make gate-x`` on the netlists of the layout runs listed in Layout results, whose RTL is that of this release (the ``tnb_ord`` run of 9929257 differs from it only in assertions), and for ``tnb_cont`` on the netlist of ``make pnr-unit-tnb_cont PNR_STAGE=synth`` of commit ff9717c. ``GATE_STAGE=synth`` takes the synthesis netlist, and the routed netlist was checked too where the layout had finished (all but ``tnb_cont`` in the table). Icarus took at most 3 s to compile and 2 s to simulate a unit.

.. list-table::
   :header-rows: 1

   * - unit
     - netlist
     - control outputs checked
     - result
   * - ``tnb_rx``
     - synthesis and routed
     - 18 of 34
     - passed
   * - ``tnb_egr``
     - synthesis and routed
     - 25 of 35
     - passed
   * - ``tnb_cont``
     - synthesis, with 11 outputs compared with the reset schedule
     - 13 of 18
     - passed
   * - ``tnb_msg``
     - synthesis and routed
     - 1 of 3
     - passed
   * - ``tnb_ord``, reduced
     - synthesis and routed
     - 9 of 14
     - passed
   * - ``tnb_npt_tags``
     - synthesis and routed
     - 7 of 19
     - passed
   * - ``tnb_npt_buf``
     - synthesis and routed
     - 1 of 4
     - passed
   * - ``tnb_npt_emit``
     - synthesis and routed
     - 10 of 24
     - passed
   * - ``tnb_npt_emit_data``
     - synthesis and routed
     - 4 of 15
     - passed

``tnb_cfg`` (8 of 17) and ``tnb_xlat`` (1 of 5) passed on the synthesis netlists of their layout runs of commit d1de6ae, whose RTL is that of this release. A ``tnb_rx`` netlist of the earlier form of the count of unclassified grants (RTL of d1de6ae) fails, with ``o_np_grant`` X from 8 cycles after reset to the end (121 unknown samples), and passes when its reset inputs are held low. The testbench of ``tnb_cont``, built by Verilator on its RTL (which does not model X), fails with 4 off-schedule samples on a copy of that RTL which takes the link reset from the second registered copy of the link state.

With the reset inputs held low, the earlier form of the check passed on the synthesis netlists of every unit at commit 4afeb6f and on the routed netlists of ``tnb_rx`` and ``tnb_cont`` (flow commit ac9b1d7). The netlist of ``tnb_msg`` was the synthesis netlist of a layout run, checked with ``dv/gate/x_reset.py`` directly.

.. list-table::
   :header-rows: 1

   * - unit
     - netlist
     - control outputs checked
     - result
   * - ``tnb_rx``
     - synthesis and routed
     - 18 of 33
     - passed
   * - ``tnb_xlat``
     - synthesis
     - 1 of 5
     - passed
   * - ``tnb_ord``
     - synthesis
     - 9 of 14
     - passed
   * - ``tnb_npt``
     - synthesis
     - 11 of 19
     - passed
   * - ``tnb_cfg``
     - synthesis
     - 8 of 17
     - passed
   * - ``tnb_egr``
     - synthesis
     - 24 of 31
     - passed
   * - ``tnb_cont``
     - synthesis and routed
     - 11 of 16
     - passed
   * - ``tnb_msg``
     - synthesis and routed
     - 1 of 3
     - passed

The check fails as it should on a copy of the ``tnb_cont`` netlist whose ``o_a_irq`` flop holds its own output (X in every sampled cycle).

``make gate-x-top`` passes on the netlist of ``make synth`` made from the RTL of commit cce739c, whose synthesized logic is that of this release. It checks 8 of the 12 control outputs, and RX ready and the NP grant rise on both sides. Icarus compiled the netlist in 74 s and simulated it in 94 s. It passed in the same way on the netlists of commits fee031b and 9929257.

The netlist of commit fb0ce20 failed this check, with ``o_a_np_grant`` and ``o_b_np_grant`` X from 8 cycles after reset to the end (244 unknown samples). The X started in ``unclassified_r[5:3]`` of ``tnb_rx_grant`` on each side. ASAP7 has no flop with a synchronous reset, so synthesis folded the reset, the choice of the take-back and the subtraction into one cone in which the flop's output returns in both polarities, and under reset the next value reduced to Q and not Q. That is 0 in logic and stays X in simulation from an X start. The count now feeds one adder whose sum the reset gates, and the netlists of 9929257 and fee031b keep both grants known. In the fb0ce20 netlist about 4,900 flops that synthesis gave a reset or clear were still X 60 cycles after reset, none of them reaching a checked output. That count was not repeated on the new netlist.

The unit check drives only the reset indications as at the top. Every other input between units is held at 0, where the neighbouring unit can give another value after reset (``tnb_cfg`` resets ``CPL_TIMEOUT`` to its largest value, which ``tnb_npt`` receives as ``i_timeout_us``), so a unit leaves reset along the path of the top only as far as these inputs allow. The function resets of a link down, hot reset, FLR, Initiate Function Level Reset or egress stall are not run.

``make gate-top`` runs one cocotb test (``dv/gate/test_gate_top.py``) on the full netlist of ``make synth`` in Icarus. It uses the testbench of ``dv/tb``, which reaches the design through its ports only. Both hosts enumerate their side with configuration writes and reads, program one segment of window 0, send a 64-byte and a 29-byte posted write and read the 64 bytes back, then read the Command and Device Control registers again. The scoreboard checks every TLP against the reference model, and the read data must equal the written data.

``dv/gate/gate_trace.py`` logs the cycle of each phase of the test, of every TLP taken on RX or sent on TX, of every run of NP grants and of any X on RX ready, TX valid or the grant. The same lines come from the RTL run (``make run-test_gate_top TESTS=dv/gate SIM_COVERAGE=0``), so the two logs can be compared line by line.

Every flop starts from a random power-up value, as in the RTL run, where Verilator starts from random values (``+verilator+rand+reset+2``). ``dv/gate/flop_init.py`` writes a module that forces the D input of every flop of the netlist to a random bit through the first three clock edges of the reset and then releases it, so the cell models of the platform stay in use. The seed is ``gate_top_rowan`` (``GATE_TOP_SEED``). The macro contents still start X. ``GATE_TOP_INIT=x`` starts every flop from X instead.

The results below are for the netlists of ``make synth`` made from the RTL of commits cce739c (whose synthesized logic is that of this release), fee031b and 9929257, with the wall-clock limit (``GATE_TOP_TIMEOUT``) given. The start from X was not run on the netlist of cce739c.

.. list-table::
   :header-rows: 1

   * - netlist
     - flops at start
     - compile
     - simulation
     - result
   * - cce739c
     - random (``gate_top_rowan``)
     - 80 s
     - 230 s
     - passed in 511 cycles, with the same 176 trace lines as the RTL run of cce739c
   * - fee031b
     - random (``gate_top_rowan``)
     - 49 s
     - 151 s
     - passed in 511 cycles, with the same trace as the RTL run of fee031b
   * - fee031b
     - X (``GATE_TOP_INIT=x``)
     - 47 s
     - stopped by the limit of 420 s
     - failed, TX valid of side A X from cycle 422
   * - 9929257
     - random (``gate_top_rowan``)
     - 48 s
     - 164 s
     - passed in 511 cycles, with the same trace as the RTL run
   * - 9929257
     - X (``GATE_TOP_INIT=x``)
     - 56 s
     - stopped by the limit of 5,400 s at 65,652.81 ns (about 37,700 cycles)
     - failed, TX valid of side A X from cycle 422

On the RTL the test takes 511 cycles. Enumeration ends at cycle 297, the segments are programmed by cycle 301 and the bridge is quiet at 349. Both read answers are in by cycle 411, the configuration reads end at 463 and the bridge is quiet again at 511. The netlist run with random flops gives the same 176 trace lines in the same cycles. Two further runs, outside ``make``, gave the same trace: one with the seed ``gate_top_hazel``, and one from X in which only the 1,536 flops of ``read_held_r`` in the two tag trackers were given random values.

The trace below was taken on the netlist of 9929257, and the netlist of fee031b leaves the RTL run in the same cycle with the same signal. From X the netlist run follows the RTL run up to cycle 421. At cycle 422 ``o_a_tx_tvalid`` is X, where the RTL holds it low and raises it at cycle 423 for the completion of the configuration read of the Command register (tag 24). RX ready of side B follows at cycle 425, TX valid of side B at 428 and RX ready of side A at 431. The completion never leaves, so the test waits in that configuration read until the watchdog or the wall-clock limit ends it. We traced the X back with a VCD of every net of the netlist.

- At cycle 368 the tag tracker of ``u_npt_ab`` opens tag 0 for the read of side A and loads 1 into its count of held pieces (``u_npt_ab.u_tags.u_reads.read_held_r`` of tag 0). Bits 0, 1, 4 and 5 of that count stay X. The next-state logic of each of them is a select on the flop's own output (bit 0 is ``AO21x1`` with the inverted output on one AND and the output itself in the other term), and when the tag is opened both terms give 1. That is 1 in logic and X in simulation from an X start. The RTL gives ``read_held_r`` no reset, because every open loads it.
- At cycle 406 the last piece of the answer is released. The release compares the count of tag 0 with 1, so the state of tag 0 becomes X at cycle 407, where the RTL frees the tag.
- The X reaches the descriptor pick at cycle 408, the ordering of completions in ``u_ord_ba`` at 410, the emission of ``u_npt_ab`` from 411, the head of the forwarded completions of ``u_egr_a`` at 419, and the selected TLP and the TX slice of ``u_egr_a`` at 420 and 421.

This is pessimism of the simulation. The runs with random values show that, in this test, the netlist does what the RTL does once its flops hold 0 or 1, but an equivalence check of the netlist against the RTL was not run. From X, 72,110 of the 99,137 flops are still X 60 cycles after reset, and they were not sorted into data and control. The run with values in ``read_held_r`` alone suggests that a reset of ``read_held_r`` in ``tnb_npt_reads`` would let this test pass from X as well, which was not tried.

The netlist of commit fb0ce20 had not finished enumerating either side after about 16,700 cycles, when the wall-clock limit stopped it, and that run was not traced.

Running
-------

.. code-block:: text

   make synth                      synthesis and slow-corner timing, fails on negative slack
   make synth-timing               the timing alone again, on the netlist of make synth
   make pnr                        layout of every unit, outside CI
   make pnr PNR_DESIGNS=tnb_egr    layout of one unit
   make pnr-unit-tnb_egr PNR_STAGE=cts
                                   one unit through clock tree synthesis only
   make pnr-unit-tnb_npt_emit PNR_STAGE=synth
                                   the cell count of one unit or piece, without layout
   make pnr-latency                insertion delays of the units after clock tree synthesis

``make synth`` prints the summary by unit. The reports are in ``build/syn/reports/asap7/tnb/base``:

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``synth_stat.txt``
     - cell count and area from Yosys
   * - ``tnb_timing_summary.txt``
     - cells, area, macros, the worst path of each unit, and the worst and the deepest path from an input port with their cell counts
   * - ``tnb_timing_wc.rpt``
     - the 20 worst endpoints and the 3 worst paths in full of each unit, the worst and the deepest input path in full, the constraint checks and the reset paths with the cut lifted
