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

All figures in this section were measured by ``make synth`` on the design with containment and messages, before the last containment fixes in ``tnb_rx`` and ``tnb_npt`` (containment decided before the window checks, the ID check of orphaned pieces, the answer order of the emission and the release of reads stranded by a requester reset). Those fixes add little logic, and the design was not synthesized again after them. Timing is at the slow corner with an ideal clock and no wire parasitics, so every slack here is optimistic. An earlier run, on the design with the read path only, gave 519,472 cells and 318.3 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells, macros included
     - 632,249
   * - macros
     - 42 (8 ``fakeram7_256x32``, 16 ``fakeram7_256x256``, 18 ``fakeregfile_128x64``)
   * - area
     - 134,425.6 µm², of which 51,735.4 µm² are macros
   * - registers
     - 91,617 flops in the units, and 118 without a name
   * - worst setup slack
     - 94.1 ps
   * - failing endpoints
     - 0
   * - synthesis run time
     - 6,698 s for the flow's synthesis step, most of it in abc (wall clock on a shared machine)
   * - timing run time
     - 218 s

No path fails, so no RTL change was needed for timing. The worst path of each unit is listed below, with the start and end from the report.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - cells
     - start and end
   * - ``u_npt_ab``
     - 94.1
     - 29
     - ``i_b_link_up`` to ``u_tags.due_slot_r[16]``
   * - ``u_npt_ba``
     - 133.7
     - 28
     - ``i_a_link_up`` to ``u_tags.due_slot_r[347]``
   * - ``u_ord_ba``
     - 281.9
     - 26
     - ``i_a_link_up`` to ``o_p_hdr_free[0]``
   * - ``u_cont``
     - 290.6
     - 24
     - ``i_b_hot_reset`` to ``o_dropped[19]``
   * - ``u_egr_a``
     - 305.4
     - 23
     - ``i_a_link_up`` to ``u_credit.data_sum_r[15]``
   * - ``u_egr_b``
     - 310.0
     - 22
     - ``i_b_link_up`` to ``u_credit.hdr_cons_r[11]``
   * - ``u_ord_ab``
     - 311.0
     - 24
     - ``i_b_hot_reset`` to ``o_p_hdr_free[2]``
   * - ``u_cfg_a``
     - 322.9
     - 24
     - ``u_rx_a.s4_op_r[0]`` to ``u_regs.counter_r[2][18]``
   * - ``u_cfg_b``
     - 342.6
     - 24
     - ``u_rx_b.s4_op_r[1]`` to ``u_regs.counter_r[0][18]``
   * - ``u_xlat_a``
     - 566.1
     - 26
     - ``u_rx_a.s2_dw0[31]`` to ``flop_rdata_r[32]``
   * - ``u_msg_a``
     - 643.8
     - 25
     - ``out_r[27]`` to ``sel_r[31]``
   * - ``u_rx_b``
     - 671.7
     - 24
     - ``s1_dw0[29]`` to ``s2_abort_r``
   * - ``u_rx_a``
     - 677.1
     - 23
     - ``s1_dw0[31]`` to ``s2_bar0_r``
   * - ``u_xlat_b``
     - 689.5
     - 24
     - ``u_rx_b.s2_dw0[31]`` to ``flop_rdata_r[32]``
   * - ``u_msg_b``
     - 807.7
     - 13
     - ``i_b_hot_reset`` to ``pba_r[31]``
   * - outputs
     - 927.7
     - 4
     - ``i_b_hot_reset`` to ``o_b_rx_tready``
   * - top-level registers
     - 955.8
     - 17
     - ``u_npt_ba.u_emit.u_data.seq_slot_r[2]`` to an unnamed register

The worst paths now start at the link-state inputs. ``tnb_top`` gates the TX ready seen by each egress with the raw link state, so that no beat is counted while the port is held, and that gate sits in front of the path that was worst before: the egress decision, the grant of the read-piece source, the issue into the tag tracker and the pop of the NP queue. These are the first paths to watch after placement, and a registered link state at the top would take the gate out of the path at the cost of one cycle of reaction.

Caveats
-------

- There are no wire parasitics before placement. The deepest paths have about 20 cells, and wire delay on the 512-bit buses will take part of the margin.
- 118 registers came out of synthesis without a name. The report attributes each one to the unit of the worst endpoint it drives and lists them.
- With the reset cut lifted, every endpoint is constrained, and ``make synth`` fails if that stops being true. The reset-path figures of the earlier run were not taken again.
- The fast-corner libraries of the platform differ from the slow ones on the XOR and half-adder arcs, and the single-corner macro libraries are read only once for both corners. Both give warnings when the corners are loaded. Only the slow corner is used here.
- Hold, the fast corner, power and the gate-level simulation of the netlist were not run.

Layout
------

``make pnr`` runs the flow from floorplan to the finish stage. It has not been run yet. The full design has 632,249 cells, which is far more than lays out within the memory of the project's machines. Layout therefore runs unit by unit on ``tnb_rx``, ``tnb_xlat``, ``tnb_ord``, ``tnb_npt``, ``tnb_cfg`` and ``tnb_egr`` with their default parameters (``tnb_cont`` and ``tnb_msg`` are not in the list yet) (``PNR_DESIGNS`` selects them). Each unit gets the same SDC, so its ports get the same 20 % budget. After floorplan the target appends an ``unset_path_exceptions`` for ``i_rst_n`` to the floorplan SDC, which every later stage reads.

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
