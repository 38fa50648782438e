Trinidad-NTB synthesis and timing
=================================

We synthesize ``tnb_top`` at full size for ASAP7 with the stock OpenROAD flow and time it at the slow corner before any placement. The aim at this stage is to find long paths early, unit by unit, while the RTL can still change cheaply. The posted and read paths are in ``tnb_top`` now, so containment and messages are not in these figures.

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
     - ``fakeram7_256x32``, ``fakeram7_256x256``, ``fakeregfile_128x64``
     - the three macro shapes the RAM wrappers use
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

The clock ``i_clk`` has a period of 1,739 ps (575 MHz). Every port other than the clock has a maximum input or output delay of 348 ps (20 % of the period) and a minimum of 0.

- Both PCIe controllers run on ``i_clk`` and drive and sample the ports from flops, so 20 % covers their clock-to-output or setup time and the wiring to the bridge.
- The minimum of 0 assumes the controller launches with no delay and needs no hold time. Hold is not analyzed before clock tree synthesis.
- ``i_rst_n`` has a false path. The synchronous reset reaches every control flop, the RAM write enables and the port handshake gates, and its net is buffered for that load only at placement. ``make pnr`` lifts this exception from the floorplan SDC on, so the reset is timed from placement onward.

Results
-------

All figures in this section were measured by ``make synth`` on the design with the read path and before the all-ones answer budget was added to ``tnb_rx_grant`` and ``tnb_npt_reads``. Timing is at the slow corner with an ideal clock and no wire parasitics, so every slack here is optimistic.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, macros included
     - 519,472
   * - macros
     - 42 (8 ``fakeram7_256x32``, 16 ``fakeram7_256x256``, 18 ``fakeregfile_128x64``)
   * - area
     - 120,112.1 µm², of which 51,735.4 µm² are macros
   * - registers
     - 78,602 flops
   * - worst setup slack
     - 318.3 ps
   * - failing endpoints
     - 0
   * - synthesis run time
     - 3,153 s for the flow's synthesis step, most of it in abc (wall clock on a shared machine)
   * - timing run time
     - 146 s

No path fails, so no RTL change was needed for timing. The worst path of each unit is listed below, with the start and end from the report.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - cells
     - start and end
   * - ``u_npt_ba``
     - 318.3
     - 24
     - ``i_a_tx_tready`` to ``u_tags.tag_state_r[220]``
   * - ``u_npt_ab``
     - 368.5
     - 21
     - ``i_b_tx_tready`` to ``u_tags.expired_valid_r``
   * - ``u_ord_ab``
     - 433.4
     - 21
     - ``i_b_tx_tready`` to ``o_p_hdr_free[0]``
   * - ``u_egr_a``
     - 461.4
     - 20
     - ``i_a_tx_tready`` to ``u_credit.data_sum_r[47]``
   * - ``u_ord_ba``
     - 480.1
     - 24
     - an unnamed register to ``o_p_hdr_free[0]``
   * - ``u_egr_b``
     - 497.6
     - 22
     - an unnamed register to ``u_credit.data_left_r[12]``
   * - ``u_cfg_b``
     - 515.3
     - 20
     - ``u_rx_b.pipe_valid_r[2]`` to ``u_regs.counter_r[3][0]``
   * - ``u_cfg_a``
     - 521.2
     - 21
     - ``u_rx_a.pipe_valid_r[2]`` to ``u_regs.counter_r[3][10]``
   * - ``u_xlat_b``
     - 679.2
     - 23
     - ``u_rx_b.s2_dw0[31]`` to ``flop_rdata_r[32]``
   * - ``u_xlat_a``
     - 751.2
     - 22
     - ``u_rx_a.s2_dw0[31]`` to ``flop_rdata_r[0]``
   * - ``u_rx_b``
     - 781.7
     - 20
     - ``s1_dw0[31]`` to ``s2_op_r[0]``
   * - ``u_rx_a``
     - 815.4
     - 19
     - ``s1_dw0[31]`` to ``s2_op_r[0]``
   * - top-level registers
     - 1,035.8
     - 16
     - ``u_npt_ab.u_emit.u_data.seq_slot_r[0]`` to an unnamed register
   * - outputs
     - 1,255.5
     - 1
     - ``u_egr_b.o_tx_tvalid`` to ``o_b_tx_tvalid``

The three worst units share one start, the TX ready input. In the egress it decides the next TLP and the grant, and the grant of the read-piece source goes on in the same cycle into the issue of the tag tracker and the pop of the NP queue, and from there into ord's free count. These are the first paths to watch after placement.

Caveats
-------

- There are no wire parasitics before placement. The deepest paths have about 20 cells, and wire delay on the 512-bit buses will take part of the margin.
- 96 registers came out of synthesis without a name. The report attributes each one to the unit of the worst endpoint it drives and lists them.
- With the reset cut, one endpoint is unconstrained (``u_egr_b.u_credit.data_ok_r[1]``), because its D input depends on the reset only. With the cut lifted, every endpoint is constrained, and ``make synth`` fails if that stops being true. The worst reset path then has 736.3 ps of slack, to ``o_a_np_grant``.
- The fast-corner libraries of the platform differ from the slow ones on the XOR and half-adder arcs, and the single-corner macro libraries are read only once for both corners. Both give warnings when the corners are loaded. Only the slow corner is used here.
- Hold, the fast corner, power and the gate-level simulation of the netlist were not run.

Layout
------

``make pnr`` runs the flow from floorplan to the finish stage. It has not been run yet. The full design has 519,472 cells, which is far more than lays out within the memory of the project's machines. Layout therefore runs unit by unit on ``tnb_rx``, ``tnb_xlat``, ``tnb_ord``, ``tnb_npt``, ``tnb_cfg`` and ``tnb_egr`` with their default parameters (``PNR_DESIGNS`` selects them). Each unit gets the same SDC, so its ports get the same 20 % budget. After floorplan the target appends an ``unset_path_exceptions`` for ``i_rst_n`` to the floorplan SDC, which every later stage reads.

Running
-------

.. code-block:: text

   make synth                      synthesis and slow-corner timing, fails on negative slack
   make pnr                        layout of every unit, outside CI
   make pnr PNR_DESIGNS=tnb_egr    layout of one unit

``make synth`` prints the summary by unit. The reports are in ``build/syn/reports/asap7/tnb/base``:

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``synth_stat.txt``
     - cell count and area from Yosys
   * - ``tnb_timing_summary.txt``
     - cells, area, macros and the worst path of each unit
   * - ``tnb_timing_wc.rpt``
     - the 20 worst endpoints and the 3 worst paths in full of each unit, the constraint checks and the reset paths with the cut lifted
