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

The previous SDC put the ports on a virtual clock whose latency spanned every unit at both corners (73.3 to 324.5 ps), because ``set_clock_latency`` takes no corner. At the fast corner that asked an output of a unit with a short tree to hold its value up to 251 ps past its own clock, and the hold buffers this took grew ``tnb_rx`` by 52.8 % and ``tnb_egr`` by 43.9 % until neither could be placed and routed (Layout results).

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

All figures in this section were measured by ``make synth`` on commit 86f9994, which has the TX register slice, the registered recall check, the configuration requests held through an Initiate FLR and the egress stall drop. Later commits changed the TX discard flag and the owed start of ``tnb_egr`` (a61bac1, 62ca6e0) and the dropped-write counter of ``tnb_cont`` (83757f9), and were not synthesized at full size. The run had the port delays of the previous SDC, on the ideal edge of ``i_clk`` with no latency, so its input paths had more setup slack and its output paths less than ``port_clk`` now gives. Timing is at the slow corner with an ideal clock and no wire parasitics, so every slack here is optimistic. The previous run, on a design without those changes, gave 632,249 cells and 94.1 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, macros included
     - 662,088
   * - macros
     - 42 (8 ``fakeram7_256x32``, 16 ``fakeram7_256x256``, 18 ``fakeregfile_128x64``)
   * - area
     - 138,354.0 µm², of which 51,735.4 µm² are macros
   * - registers
     - 96,069 flops in the units, and 136 without a name
   * - worst setup slack
     - 175.8 ps
   * - failing endpoints
     - 0
   * - synthesis run time
     - 3,271 s for the flow's synthesis step, most of it in abc (wall clock on a shared machine)
   * - timing run time
     - 130 s

No path fails. The worst path of each unit is listed below, with the start and end from the report.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - cells
     - start and end
   * - ``u_cont``
     - 175.8
     - 23
     - ``i_a_link_up`` to ``u_cont.o_dropped[11]``
   * - ``u_npt_ba``
     - 262.6
     - 30
     - ``u_rx_a.u_route.o_hdr[72]`` to ``u_npt_ba.u_tags.due_slot_r[267]``
   * - ``u_npt_ab``
     - 277.5
     - 29
     - ``u_npt_ab.u_tags.checked_head_r[0]`` to ``u_npt_ab.u_tags.due_slot_r[491]``
   * - ``u_ord_ab``
     - 303.0
     - 23
     - ``i_b_tx_tready`` to ``u_ord_ab.o_p_hdr_free[0]``
   * - ``u_ord_ba``
     - 305.4
     - 25
     - ``i_a_link_up`` to ``u_ord_ba.o_p_hdr_free[0]``
   * - ``u_egr_a``
     - 361.2
     - 22
     - ``u_egr_a.u_post.part2_base_r[7]`` to ``u_egr_a.u_post.part2_address_r[63]``
   * - ``u_egr_b``
     - 379.1
     - 22
     - ``u_egr_b.u_post.part2_base_r[7]`` to ``u_egr_b.u_post.part2_address_r[63]``
   * - ``u_cfg_a``
     - 411.0
     - 24
     - ``u_rx_a.u_output.pipe_valid_r[2]`` to ``u_cfg_a.u_regs.counter_r[0][18]``
   * - ``u_cfg_b``
     - 460.3
     - 25
     - ``u_rx_b.u_output.pipe_first_r[2]`` to ``u_cfg_b.u_regs.counter_r[2][0]``
   * - ``u_xlat_b``
     - 588.6
     - 25
     - ``u_rx_b.u_route.s2_dw0[31]`` to ``u_xlat_b.flop_rdata_r[0]``
   * - ``u_rx_b``
     - 620.6
     - 23
     - ``u_cont.o_fail[1]`` to ``u_rx_b.u_output.u_grant.np_free_r[5]``
   * - ``u_rx_a``
     - 634.7
     - 22
     - ``u_rx_a.s1_hdr_r[27]`` to ``u_rx_a.u_output.u_grant.np_free_r[5]``
   * - ``u_xlat_a``
     - 638.9
     - 25
     - ``u_rx_a.u_route.s2_dw0[31]`` to ``u_xlat_a.flop_rdata_r[32]``
   * - ``u_msg_b``
     - 720.1
     - 16
     - ``i_b_tx_tready`` to ``u_msg_b.pba_r[27]``
   * - ``u_msg_a``
     - 721.2
     - 16
     - ``i_a_link_up`` to ``u_msg_a.pba_r[31]``
   * - top-level registers
     - 910.7
     - 16
     - two registers without a name
   * - ``outputs``
     - 928.3
     - 3
     - ``i_b_link_up`` to ``o_b_rx_tready``

The TX ready input no longer reaches the egress decision, the read-piece grant or the tag tracker. It loads the TX register slice and the started pulses only. Input ports still reach deep logic, though. The link-state inputs reach the dropped-write counter of ``tnb_cont`` (23 cells, the worst path at 175.8 ps) and the header room of ``tnb_ord`` (25 cells), and ``i_b_tx_tready`` reaches the header room of ``tnb_ord`` through the started pulse and the posted retire (23 cells). The architecture wants an input port to reach only a shallow gate and flops, so these are the next paths to take out.

Caveats
-------

- There are no wire parasitics before placement. The deepest paths have about 20 cells, and wire delay on the 512-bit buses will take part of the margin.
- 136 registers came out of synthesis without a name. The report attributes each one to the unit of the worst endpoint it drives and lists them.
- With the reset cut lifted, every endpoint is constrained, and ``make synth`` fails if that stops being true. The reset-path figures of the earlier run were not taken again.
- The fast-corner libraries of the platform differ from the slow ones on the XOR and half-adder arcs, and the single-corner macro libraries are read only once for both corners. Both give warnings when the corners are loaded. Only the slow corner is used here.
- ``make synth`` analyzes neither hold nor the fast corner, and power was not analyzed. Layout and the gate-level checks below cover the units.

Layout
------

``make pnr`` lays out every unit named in ``PNR_DESIGNS``, by default all eight (``tnb_rx``, ``tnb_xlat``, ``tnb_ord``, ``tnb_npt``, ``tnb_cfg``, ``tnb_egr``, ``tnb_cont`` and ``tnb_msg``). Each unit is synthesized on its own and taken through the flow's finish stage with the configuration and SDC of ``make synth``, so its ports get the same port clock and 20 % budget. The full design is far past what lays out within the memory here, so layout is by unit. A unit that has more than 40,000 cells after synthesis (``PNR_CELL_LIMIT``) is laid out only at the reduced size that ``PNR_PARAMS_<unit>`` sets through its parameters, which reach the flow as ``VERILOG_TOP_PARAMS``. A unit that fails does not stop the others. The table of figures follows the last unit, and ``make pnr`` fails when a unit has no figures or misses one of the limits below.

- Every net is routed and the detailed router reports no violation.
- No setup or hold slack is negative at the slow (``WC``) or the fast (``BC``) corner, with the parasitics that OpenRCX extracts in the finish stage and a propagated clock.
- A path from ``i_rst_n`` is timed.
- The unit was timed with the latency of ``port_clk`` that ``syn/constraint.sdc`` has now.

The target adds three things to the stock flow, the last two through the flow's own hooks:

- After floorplan the target appends ``unset_path_exceptions -setup -hold -from [get_ports {i_rst_n}]`` to the floorplan SDC, which the placement stages read. The SDC written after clock tree synthesis (``4_cts.sdc``) no longer has the false path, so the reset is timed from placement on.
- The flow repairs hold after clock tree synthesis and again after global routing, at both corners at once, and stops with an error (``RSZ-0060``) at 20 % added buffers. ``syn/pnr_hold.tcl`` (``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``) raises that limit to the tool's maximum of 100 %, because ``tnb_cont`` needs more. Its clock tree is short (73.3 to 81.3 ps at the fast corner) while ``port_clk`` captures its outputs as late as the latest flop of ``tnb_cfg`` (324.5 ps), and its outputs come straight from flops, so every output path is padded for hold. In its clock tree synthesis stage with a latency of 150 to 230 ps, ``tnb_cont`` stopped at the 20 % limit with 337 buffers and -91.6 ps of hold slack left. The platform's hold cells (``HB1xp67`` to ``HB4xp67``) stay out of use, as the platform sets. Note that the flow makes global routing depend on the ``PRE_GLOBAL_ROUTE_TCL`` file, so a change to ``syn/pnr_hold.tcl`` routes every finished unit again.
- ``syn/pnr_timing.tcl`` (``POST_FINAL_REPORT_TCL``) writes the worst setup and hold slack of each corner over both clocks, the number of failing endpoints, the reset check, the latency of ``port_clk`` in force and the routing check to ``tnb_pnr_timing.txt``, and the worst paths to ``tnb_pnr_paths.rpt``. The flow's own finish report gives the worst slack over both corners only.

``make pnr-latency`` reads the clock tree insertion delay of every unit in ``PNR_DESIGNS`` whose clock tree synthesis has run (``make pnr-unit-<unit> PNR_STAGE=cts`` stops there), at both corners, with the earliest and the latest sink. ``syn/pnr_report.py`` (``make pnr-report``) reads the flow's metrics (``6_report.json``), ``tnb_pnr_timing.txt``, the router's violation report (``5_route_drc.rpt``) and its log, and prints one row per unit. It fails on a missing report or a line it cannot parse, when the router's log and report disagree on the number of violations, and when a unit was timed with another port clock latency than the SDC's. ``make pnr-timing`` runs the timing script again on units whose finish stage has already run, with the latency of ``port_clk`` that ``syn/constraint.sdc`` has at that time.

Layout results
^^^^^^^^^^^^^^

Under the current SDC, ``tnb_cont`` was laid out on commit 2c3bfb7, whose ``tnb_cont`` RTL is that of this release, by ``make pnr-unit-tnb_cont`` and read back with ``make pnr-report``. It is placed at 20 % utilization (``syn/config.mk``), and hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``) in every unit. This was the second attempt at the unit under this SDC, and it misses hold at the fast corner by 4.1 ps. ``tnb_xlat``, whose RTL has not changed since, was laid out on commit 4550828, before the margin was added, and misses hold at the fast corner by 26.2 ps.

.. list-table::
   :header-rows: 1

   * - unit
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
   * - ``tnb_cont``
     - 7,291
     - 4,364
     - 811.1
     - 34.6 %
     - 10.0
     - 31.7
     - 434.5
     - -4.1 (5 endpoints)
     - timed
     - yes
     - 0
   * - ``tnb_xlat``
     - 11,453
     - 1,478
     - 2,778.6
     - 40.4 %
     - 217.6
     - 13.2
     - 660.8
     - -26.2 (110 endpoints)
     - timed
     - yes
     - 0

The five failing endpoints are the outputs ``o_hdr[49]``, ``o_hdr[63]``, ``o_hdr[50]``, ``o_hdr[54]`` and ``o_hdr[55]`` (-4.1 to -0.2 ps), which come straight from flops and which ``port_clk`` captures at its maximum latency of 324.5 ps, the latest sink of ``tnb_cfg`` at WC, while the unit's own clock reaches its flops at about 64 to 74 ps at BC. The worst setup path at WC runs from ``i_b_init_flr`` to ``o_event_early``, an output decoded from the registered inputs for the egress, with 10.0 ps. Detailed routing took 19 minutes and 3.1 GB. The 110 failing endpoints of ``tnb_xlat`` are outputs too, led by ``o_table_hit[0]`` (-26.2 ps) and the segment base bits ``o_seg_base`` read from its macros (-22.6 ps and less), all captured by ``port_clk`` at 324.5 ps. Its detailed routing took 91 minutes and 4.4 GB. The first attempt, on commit 50aacaf at 40 % utilization and without the margin, failed in global routing, where detailed placement could not place the 531 hold buffers that repair added after global routing (``DPL-0036``). A run of the older ``tnb_cont`` RTL (1,215 cells after synthesis) at 20 % utilization without the margin routed with no violation and missed hold at BC by 15.9 ps on 103 endpoints.

``tnb_egr`` (27,995 cells after synthesis) was laid out on commit 59b1ff9, its first run under this SDC, and failed in clock tree synthesis. Hold repair found 4,694 failing endpoints, the worst at -223.3 ps on ``o_marker_data``, which ``tnb_egr_post`` drives straight from the input ``i_pld_data``, so the whole port latency range has to be padded at the unit's boundary. Repair grew the unit by 43.9 % to 55,696 cells, left -7.3 ps within its 20 ps margin after 1,336 s, and detailed placement then could not place one of its buffers (``DPL-0036``). At the top level that path runs from the payload FIFO of ``tnb_ord`` through the egress to ``tnb_msg`` between flops. ``tnb_rx`` (13,410 cells after synthesis) was laid out on commit 2ba69fa, its first run under this SDC, and failed in global routing with congestion (``GRT-0116``). Hold repair after global routing had grown it by 52.8 % and still left -86.1 ps on ``o_cpl_beat_data[60]``, an output of the completion data path toward the tag tracker. ``tnb_cfg``, ``tnb_msg``, ``tnb_ord`` and ``tnb_npt`` were not laid out on the current RTL.

The hold repair of the clock tree synthesis stage with the final range gave the figures below for two units of commit 86bc774, from the stage's log.

.. list-table::
   :header-rows: 1

   * - unit
     - endpoints failing hold before repair
     - worst hold slack before repair (ps)
     - after repair (ps)
     - area added
   * - ``tnb_rx``
     - 2,707
     - -180.9 (``o_np_desc[10]``)
     - +0.006
     - 64.1 %
   * - ``tnb_xlat``
     - 385
     - -129.7 (``o_table_rdata[14]``)
     - -73.1 (``o_table_hit[1]``)
     - 2.0 %

The repair after global routing met hold on ``tnb_xlat`` with 160 more buffers (+0.29 ps). Its worst path before that ran from the flop ``o_table_hit[1]`` straight to its port, which ``port_clk`` captures at 324.5 ps for hold, about 160 to 210 ps after the unit's own clock reaches its flops at BC.

The figures below were measured under the previous SDC, whose port delays referred to the ideal edge of ``i_clk`` with a minimum of 0, by ``make pnr`` (units run one at a time with ``make pnr-unit-<unit>``) and read back with ``make pnr-report``, on the RTL of commit 4afeb6f. The flow commit is the one whose ``syn/`` the unit was laid out with. Cells exclude fillers, and the buffers are those the flow's timing repair added. Slack is in ps at the 1,739 ps clock, with OpenRCX parasitics and a propagated clock.

.. list-table::
   :header-rows: 1

   * - unit
     - flow commit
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
     - 812c12b
     - 20,126
     - 10,061
     - 2,563.5
     - 56.9 %
     - 346.0
     - 55.9
     - 728.7
     - 25.7
     - timed, 562.3
     - yes
     - 0
   * - ``tnb_cont``
     - 6ff7aba to clock tree synthesis, a1861c4 from global routing on
     - 2,527
     - 1,343
     - 269.4
     - 62.0 %
     - 907.0
     - 12.2
     - 1,174.7
     - 4.1
     - timed, 1,041.0
     - yes
     - 0

The worst setup path of ``tnb_rx`` runs from ``i_func_reset`` to the output ``o_pld_commit``. Of its 20,126 cells, 10,061 are buffers of timing repair, 7,354 of them inserted for hold after clock tree synthesis, and its detailed routing took 73 minutes and 5.5 GB. The worst setup path of ``tnb_cont`` runs from ``i_a_cause_clear`` to ``o_hdr[1]``. Its hold is met with 1,343 buffers against 1,179 cells of logic. Its clock tree synthesis ran with the buffer limit raised but before the hold cells were allowed, and it met hold without them. A run wholly on 6ff7aba gave the same figures within 0.3 ps.

Three units were stopped during detailed routing to keep the runs within their share of the machine's memory, and ``tnb_msg`` was not laid out with this flow. The figures below are the flow's own after global routing (``5_1_grt.json``), with estimated parasitics and the worst slack over both corners. They are not sign-off figures.

.. list-table::
   :header-rows: 1

   * - unit
     - flow commit
     - cells
     - area (µm²)
     - utilization
     - worst setup slack (ps)
     - worst hold slack (ps)
   * - ``tnb_xlat``
     - a1861c4
     - 10,887
     - 2,748.0
     - 39.9 %
     - 70.7
     - 6.5
   * - ``tnb_cfg``
     - 812c12b (hold repair of clock tree synthesis with ``BUFx2`` only), a1861c4 after it
     - 33,854
     - 4,224.5
     - 46.2 %
     - 18.9
     - 26.9
   * - ``tnb_egr``
     - a1861c4
     - 28,789
     - 3,866.2
     - 53.6 %
     - 6.1
     - 19.6

The worst setup path of ``tnb_egr`` after global routing starts at ``i_pld_valid`` and ends at ``u_msix.u_stage.spare_r[109]``, through five ``HB4xp67`` hold cells (about 480 ps) that hold repair put on the same logic. The worst setup path of ``tnb_cfg`` starts at ``i_loc_req[144]`` and ends at ``u_regs.log_hdr_r[114]``, through fifteen ``BUFx2`` hold buffers. Both paths have a short branch from the same input that hold repair pads, and the padding sits where the long branch passes too. No path of a unit fails after global routing.

Sizes of the units
^^^^^^^^^^^^^^^^^^

The cell counts below come from the synthesis step of ``make pnr-unit-<unit>``, for each unit alone at full size. ``tnb_ord`` and ``tnb_npt`` are past the limit at full size, and their figures are from commit 4afeb6f.

.. list-table::
   :header-rows: 1

   * - unit
     - commit
     - cells after synthesis
     - macros
     - laid out
   * - ``tnb_rx``
     - 86bc774
     - 13,415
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
     - only at a reduced size
   * - ``tnb_cfg``
     - 86bc774
     - 30,002
     - 0
     - yes
   * - ``tnb_egr``
     - 86bc774
     - 22,093
     - 0
     - yes
   * - ``tnb_cont``
     - 86bc774
     - 1,208
     - 0
     - yes
   * - ``tnb_msg``
     - 86bc774
     - 33,691
     - 0
     - yes

Most of the flops of ``tnb_ord`` at full size are queue entries (4,064 in the NP queue of 32, 2,912 in the posted header FIFO of 32, 2,304 in the completion queue of 128), and the rest of its cells are the selection logic of those queues. In ``tnb_npt`` the per-tag state of 128 tags and the emission's 8-line payload FIFO hold most of the 19,571 flops. Since commit c47fb29 both sizes are parameters of the units, passed down from ``tnb_top`` with the package values as defaults, and ``syn/synth.mk`` sets the reduced sizes of layout:

- ``PNR_PARAMS_tnb_ord``: ``P_HDR_DEPTH`` 16, ``NP_DEPTH`` 16, ``CPL_DEPTH`` 32 and ``ARRIVAL_W`` 6.
- ``PNR_PARAMS_tnb_npt``: ``TAGS`` 8, ``TAG_W`` 3 and ``SHORT_TAGS`` 2. The completion datapath of ``tnb_npt`` does not scale with the tags and takes about 28,000 cells alone, so only eight tags fit under the limit.

Gate-level checks
-----------------

``make gate-x`` starts the netlist of each unit from X in Icarus Verilog, with the platform's cell models (``*RVT*.v`` and ``empty.v``) and the macro models of ``dv/gate/tnb_gate_macros.v``, which read like the RAM wrappers' own models. ``dv/gate/x_reset.py`` writes the testbench from the netlist's port list. Every input other than the clock is held at 0, except the link-up inputs, and the reset is asserted for 32 cycles. The link-up inputs rise 4 cycles after the reset is released, so the outputs that the link state gates are checked with the function resets over. From the last cycle of reset on, for 128 cycles, every control output is sampled at the falling clock edge, and the check fails on any X or Z bit. On the full netlist the check also fails unless RX ready and the grant of both sides go high in that time, which shows that both sides left their function reset. The control outputs are picked by name: the valids, readies, grants, stream ends and interrupts, the pops, frees, releases and other strobes toward the neighbouring units, and the reset, event and idle outputs of containment. A field that travels with a valid is data, such as a window index, byte enables, or an output whose name with ``_valid`` added is also an output. The list of each unit is written next to its testbench (``control_outputs.txt``). ``GATE_STAGE=synth`` takes the netlist of the synthesis step (``1_2_yosys.v``) in place of the routed one (``6_final.v``), and ``make gate-x-top`` checks the full netlist of ``make synth`` in the same way.

The results below were measured with ``make gate-x`` on flow commit ac9b1d7, on the RTL of commit 4afeb6f. Every unit passes. Icarus took at most 10 s to compile and 9 s to simulate a unit (``tnb_npt``). The netlist of ``tnb_msg`` was the synthesis netlist of a layout run of 4afeb6f, checked with ``dv/gate/x_reset.py`` directly.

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
     - synthesis
     - 1 of 3
     - passed

The check fails as it should on a copy of the ``tnb_cont`` netlist whose ``o_a_irq`` flop holds its own output (X in every sampled cycle). ``make gate-x-top`` has not been run, because ``make synth`` has not been run on the current RTL, which has the registered drop pulses of ``tnb_cont`` (83757f9) and the registered posted retire and unit sizes of ``tnb_ord`` and ``tnb_npt`` (c47fb29).

``make gate-top`` runs one cocotb test (``dv/gate/test_gate_top.py``) on the full netlist of ``make synth`` in Icarus. It uses the testbench of ``dv/tb``, which reaches the design through its ports only. Both hosts enumerate their side with configuration writes and reads, program one segment of window 0, send a 64-byte and a 29-byte posted write and read the 64 bytes back, then read the Command and Device Control registers again. The scoreboard checks every TLP against the reference model, and the read data must equal the written data.

``make gate-top`` has not been run, for the same reason. The test passes on the RTL in Verilator (``make run-test_gate_top TESTS=dv/gate SIM_COVERAGE=0`` on commit 8d8526e) in 510 cycles, with 4 writes, 2 read pieces and 52 completions matched by the scoreboard. Since commit c47fb29 ``tnb_top`` passes the sizes of ``tnb_ord`` and ``tnb_npt`` down as parameters, so a netlist of the whole design at a reduced size could be made, but ``make gate-top`` reads the full netlist of ``make synth`` and no reduced one was made. At full size the netlist has about 632,000 cells. Icarus compiled ``tnb_npt`` (167,804 cells) in 10 s and ran 96 idle cycles in 9 s, so we expect the full netlist to compile in minutes and the 510 cycles to take well under an hour, but this has not been measured.

Running
-------

.. code-block:: text

   make synth                      synthesis and slow-corner timing, fails on negative slack
   make synth-timing               the timing alone again, on the netlist of make synth
   make pnr                        layout of every unit, outside CI
   make pnr PNR_DESIGNS=tnb_egr    layout of one unit
   make pnr-unit-tnb_egr PNR_STAGE=cts
                                   one unit through clock tree synthesis only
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
