# Trinidad-NTB

Trinidad-NTB is a two-port PCIe non-transparent bridge for a Gen5 x8 link on each side, written in SystemVerilog. Each side looks to its host like an ordinary Type 0 endpoint with a register BAR and two translated 64-bit windows, and memory writes and reads cross from one host's window into the other host's memory. The block sits between two PCIe controllers' transaction layers, with 512-bit TLP streams and one 575 MHz clock.

```
             +-----------------------------------------------------------+
   RX A ---> | tnb_rx A --P, NP--> tnb_ord AB --------------> tnb_egr B  | ---> TX B
             |   |  |                 ^ Cpl queue          pieces |      |
             |   v  |                 |                           v      |
             | tnb_xlat A             +------ tnb_npt BA     tnb_npt AB  |
             |      |  completions for B's reads ^     tags, buffer |    |
             |      +----------------------------+      answers     v    |
             |   tnb_cfg A  ----local completions, messages--> tnb_egr A | ---> TX A
             |       |                                          ^        |
             |   tnb_msg A <--markers, MSI-X writes--------------+        |
             |                                                           |
             |   tnb_cont: link state of both sides, function resets,    |
             |             flush and re-arm of every unit, event record  |
             +-----------------------------------------------------------+
   (side B is the mirror image: rx B, xlat B, ord BA, npt BA and AB, egr A, cfg B, msg B)
```

## What works in this release

- Posted memory writes through both windows in both directions at once, store-and-forward, in order per direction.
- Memory reads through both windows of up to 4 KB, split into pieces at the far side's Max_Read_Request_Size (128, 256 or 512 bytes), with 128 proxy tags and a 64 KB completion buffer per direction (32 tags when the far side's Extended Tag is off).
- Far completions checked by tag, requester ID, lower address, byte count and length, reassembled on address-aligned lines, and answered to the requester once the whole read has arrived, split at the near side's Max_Payload_Size with recomputed byte count and lower address and the original requester ID, tag and attributes. Poison marks every answer of the read, and a far UR or CA ends the read with one completion.
- Unexpected completions dropped, logged and counted.
- Per-piece completion timeout from a 16-slot timer wheel, programmable from 1 us to 50 ms, answered with Completer Abort or all-ones data by register, with quarantine of the timed-out tag.
- Ordering of reads and completions against posted writes by arrival stamps taken at RX, with Relaxed Ordering completions passing, and posted writes passing reads and completions that wait.
- A non-posted grant that reserves a queue entry and a local completion entry, and in all-ones mode keeps the cost of answering every accepted read at or below 900 beats.
- Translation by segment: 256 segments per window, 1 MB segments in window 0 and 64 GB in window 1 (build parameters), address bits substituted with no adder, 3 DW or 4 DW headers chosen by the translated address.
- Requester-ID admission table of 32 entries per side.
- Writes split in two when the far side's Max_Payload_Size is 128 bytes.
- Type 0 configuration space per side with BAR sizing, PM, MSI-X and PCI Express capabilities, and bus and device capture.
- BAR0 register file: identification, error log and counters, segment tables and requester-ID table, with table writes ordered exactly with the lookups of the same RX stream.
- Malformed, unsupported, poisoned and refused TLPs handled as the error table of the specification gives, with Device Status bits and ERR_COR, ERR_NONFATAL and ERR_FATAL messages.
- Far credit gating on cumulative counters with infinite flags, and the non-posted grant toward the controller.
- Containment of link down, hot reset, FLR (indication or Initiate Function Level Reset) and egress stall of either side: the failed side's function is reset and its RX held, unstarted posted writes in both directions are dropped and counted, the live side's reads are answered once (Completer Abort or all-ones data by register, real data only when the egress had already chosen the read's first completion), window traffic while contained is handled at ingress, the event record and `CONT_DROPPED` are kept for both BAR0s, the live side gets an MSI-X on its event vector, and traffic re-arms after an arm write from both hosts once the flush has finished. Configuration requests taken behind an Initiate Function Level Reset write are held through its reset and completed after it with the Completer ID from before it. An egress stall finishes only the TLP on the stalled port (and the one behind its last beat) and drops and counts the rest at once, so the live side's RX keeps taking traffic while the partner holds that TLP. It is raised once until TX takes a header again or the link goes down.
- Doorbells, scratchpads and MSI-X per side: peer doorbell and scratchpad writes travel the posted queue and are applied behind the writes sent before them, so the interrupt never passes its data. MSI-X table, PBA, vector and function masks.
- A C header for the BAR0 map (`sw/tnb_regs.h`), checked by `make test` against the offsets of the specification.

Ordering is a subset of the PCIe rules: ID-based ordering is not implemented.

## Measured results

| target | measured | make target and test |
|---|---|---|
| one 256-byte posted write every 5 cycles in each direction at once, 10,000 writes | 5.000 cycles per write in each direction (49,995 cycles from first to last header, 29.4 GB/s) | `make test`, test_perf.test_posted_throughput_both_directions |
| at most 12 cycles from first beat in to first beat out, unloaded posted write of every size up to 256 bytes | 9 to 11 cycles over 1 to 64 DW, worst 11 | `make test`, test_perf.test_posted_latency_unloaded_every_size |
| 512-byte reads against 1.5 us of far latency at 85 % of the posted figure or more (at most 11.76 cycles per read) | 11.00 cycles per read in each direction with both directions at once, 46.55 bytes per cycle, 90.9 % of the posted figure; 10.00 cycles (100 %) with one direction at a time | `make test`, test_read_perf.test_read_throughput_both_directions_at_once and test_read_throughput_far_latency_1_5_us |
| every outstanding request completed within 1,000 cycles of a link down | Completer Abort mode, 128 tags busy with 512-byte reads and a full NP queue: 160 reads answered within 175 cycles. All-ones mode at the largest load the budget admits: 11 reads of 4 KB within 880 cycles at near MPS 256, 9 within 866 cycles at near MPS 128 | `make test`, test_cont.test_containment_bound_all_tags_and_budget |
| 90 % of the RTL's lines and branches, and the test plan's cover points | 99.7 % of lines (3,520 of 3,529) and 99.6 % of branches (1,328 of 1,334) over `rtl/`, all 42 cover points hit (commit 2871156) | `make test coverage` (doc/verification.rst, Coverage) |
| synthesis on ASAP7 at 575 MHz, slow corner, before placement (RTL of commit cce739c, see doc/synthesis.rst) | 700,744 cells with 42 macros, 142,874 µm², worst setup slack +195.1 ps, no failing endpoint, every endpoint constrained | `make synth` |
| layout at 575 MHz of each unit of at most 40,000 cells: every net routed, no router violation, no negative setup or hold slack at the slow and fast corners | under the current SDC (doc/synthesis.rst, Constraints), `tnb_rx`, `tnb_xlat`, `tnb_cfg`, `tnb_egr`, `tnb_cont`, `tnb_msg`, the reduced `tnb_ord` and the four pieces of `tnb_npt` meet all of them on the current RTL, with hold slack of +4.0 ps or more at BC (doc/synthesis.rst, Layout results) | `make pnr`, `make pnr-report` |
| a netlist started from X leaves reset with every control output known | the full netlist of `make synth` from the RTL of commit cce739c passes, with 8 of 12 control outputs checked and RX ready and the NP grant of both sides rising. With the reset indications of `tnb_cont` driven, the synthesis netlist of every unit and piece of the current RTL passes, and so does every routed netlist of a finished layout (doc/synthesis.rst, Gate-level checks) | `make gate-x-top`, `make gate-x` |
| the synthesized netlist passes one top-level test | passes on the full netlist of `make synth` from the RTL of commit cce739c, with its flops started from random power-up values as in the RTL run, in 511 cycles and with the same TLPs in the same cycles as the RTL run. Started from X the netlist of commit fee031b failed at cycle 422 through X-pessimism (see Known issues), and this was not run again | `make gate-top` |

Figures are counted in clock cycles by the testbench. The read figure is limited by the RX stream that carries the far completions, 10 beats per 512-byte read, plus one beat for the other direction's read when both run at once. With far MRRS 256 the same test gives 14.14 cycles per read (70.7 %) and with 64-byte far completions 16.00 (62.5 %), as the architecture expects, and these are printed, not targets.

## Running

The test command is:

```
make -k lint elab formal mutants test coverage
```

`.ci/run` installs what this needs into `build/` and runs that command from a clean clone. It needs Verilator 5.052, slang, Yosys (with read_slang) and SymbiYosys with yices on PATH, and installs ccache, through which the simulator and mutant builds compile. The Python packages are pinned in `dv/requirements.txt`: cocotb 1.9.2, cocotbext-axi 0.1.28 and cocotbext-pcie 0.2.16. cocotb stays on the 1.9 series because cocotbext-pcie predates cocotb 2.

| target | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation and synthesis builds, waivers in `dv/lint.vlt` and the Makefile, each with its reason |
| `make elab` | Yosys reads both builds and fails on any latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of ordering, tag ownership, one answer per read, the containment re-arm rules, the egress credit gate and TX order, and the receive outcomes and reset cut at small sizes (`dv/formal`), whose concurrent forms also run in every simulation |
| `make test` | every cocotb module in `dv/tests` on the Verilator build of `tnb_top` (of their unit for `test_npt` and `test_wheel`), from random initial state |
| `make coverage` | with `make test`: line and branch coverage of `rtl/` (at least 90 % each) and every cover point of the test plan, exclusions in `dv/coverage/exclusions.txt` with their reasons |
| `make mutants` | each one-line fault of `dv/mutants/mutants.tsv` applied to a copy of `rtl/` and run against its test, which must fail in simulation (at most two rows waived as equivalent, each with its reason) |
| `make model` | the Murphi models of the ordering and tag protocols (rumur, outside CI) |
| `make synth` | synthesis of the full design for ASAP7 with the OpenROAD flow and slang, and setup timing at the slow corner by unit (outside CI) |
| `make pnr` | layout unit by unit through the flow's finish stage, every unit of at most 40,000 cells after synthesis, because the full design is past the size that routes here, then the table of `make pnr-report` (outside CI). `tnb_ord` is laid out whole at a reduced size, and `tnb_npt` at a reduced size in four pieces, its submodules `tnb_npt_tags`, `tnb_npt_buf`, `tnb_npt_emit` and `tnb_npt_emit_data` |
| `make pnr-report` | one row per laid-out unit from the flow's reports: cells, area, utilization, setup and hold slack at both corners, routing and router violations, failing on a missing or unreadable report |
| `make gate-x` | each unit's netlist from `make pnr` started from X in Icarus, held in reset with idle inputs, its link-up inputs raised after it and its function and link reset inputs released as `tnb_cont` releases them, and every control output checked for X or Z afterwards (`gate-x-top` does the same on the full netlist of `make synth`, outside CI) |
| `make gate-top` | one cocotb test through the ports of the full netlist of `make synth` in Icarus: posted writes and a read in each direction, with configuration reads, from random power-up values of the flops or from X with `GATE_TOP_INIT=x` (outside CI) |

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, with the file list `rtl/tnb.f` |
| `dv/` | testbench (`dv/tb`), tests (`dv/tests`), formal properties (`dv/formal`), coverage points and exclusions (`dv/coverage`), Murphi models, mutation table and scripts |
| `doc/` | interface specification, design notes, design review, verification plan |
| `syn/` | flow configuration, constraints, synthesis make fragment, elaboration script and macro black boxes |
| `sw/` | the C header of the BAR0 register map, `tnb_regs.h` |

## Known issues

Each line is a failing test, a missed target, a feature not built yet or a weakness found by a probe, with its reason. `dv/known_issues.txt` lists the failing tests that CI reports as known.

- `tnb_ord` and `tnb_npt` are past 40,000 cells at full size and are laid out only at the reduced sizes that `syn/synth.mk` sets. `tnb_ord` has 32,656 cells after synthesis at its reduced size and is laid out whole. `tnb_npt` has 65,106 even at eight tags, the fewest it takes, so `make pnr` lays it out in four pieces, its submodules `tnb_npt_tags` (8,799 cells), `tnb_npt_buf` (13,560), `tnb_npt_emit` (11,695) and `tnb_npt_emit_data` (29,262, the payload datapath of the emission), each under the limit after synthesis by `make pnr-unit-<piece> PNR_STAGE=synth`. The pieces leave out only its registered idle output and three event gates. Layout results of the pieces are in the line below (doc/synthesis.rst, Sizes of the units).
- Under the current SDC every unit, the reduced `tnb_ord` and the four pieces of `tnb_npt` have been laid out on the current RTL and meet every layout limit, but not in one run of `make pnr`. `tnb_cfg`, `tnb_msg` and `tnb_npt_buf` were laid out after the last change to them, and the other units on the earlier commits that doc/synthesis.rst names, whose RTL and settings are unchanged. `tnb_npt_buf` needs 15.4 GB in detailed routing, so two layouts of its size or larger cannot run beside it on a 24 GB machine (doc/synthesis.rst, Layout results).
- The port delays of the SDC assume that the clock tree of the whole design is balanced, so that any two flops, in the bridge or in a controller, are clocked at most 60 ps apart at each corner (`port_skew`, the largest spread measured inside one unit, 59.6 ps in `tnb_cfg` at WC), and each port takes half of that skew. The delays refer to the unit's first flop by name. No clock tree of the whole design has been built, so the skew it would reach is not known. The units' own trees differed by up to 181 ps at WC (doc/synthesis.rst, Constraints).
- `make gate-x` drives only the reset indications of a unit as `tnb_cont` does after a global reset. The other inputs between units are held at 0, where a neighbouring unit can give another value after reset (`tnb_npt` receives the largest `CPL_TIMEOUT` as `i_timeout_us`), and the function resets of a link down, hot reset, FLR, Initiate Function Level Reset or egress stall are not run (doc/synthesis.rst, Gate-level checks).
- `make gate-top` passes only with the flops started from random power-up values, as in the RTL run. Started from X (`GATE_TOP_INIT=x`), the netlist of commit fee031b leaves the RTL run at cycle 422, where TX valid of side A is X, and the test waits in a configuration read until the wall-clock limit stops it. The X starts in the count of held pieces of a read (`read_held_r` of `tnb_npt_reads`), which has no reset. In the netlist the next value of four of its bits is a select on the flop's own output, so the 1 loaded when a tag is opened stays X in simulation, and the release of the last piece makes the tag's state X. A reset of `read_held_r` should let the test pass from X, which was not tried. No equivalence check of the netlist against the RTL has been run (doc/synthesis.rst, Gate-level checks).
- `test_read_timeout.test_timeout_window_50000_us_both_modes` is marked skip in `make test`, because the 28.75 million cycles of a 50 ms timeout take hours of simulation. It runs when named with `TESTCASE` on the build of `FREE_CLOCK=1`, whose wrapper clocks the bridge alone through the idle waits (doc/verification.rst, Long completion timeouts). It has no recorded result: the run started outside CI on commit 86bc774 at 03:23 was stopped unfinished after 2 hours 36 minutes, and at the 0.52 ms per cycle measured at 5,000 us its 32.3 million cycles take about 4.7 hours. The longest window that has finished at the top level is 5,000 us (`test_timeout_window_5000_us_both_modes`, passed, 3,234,755 cycles in 28 minutes). The timeout at 1, 7 and 10 us runs in every `make test`. The timer wheel alone is checked at 50,000 us in every `make test` by `test_wheel.test_window_50000_us_early_and_late_in_a_slot`.
- Pieces of up to two values of `CPL_TIMEOUT` are timed at once. After a third value is written while both are in use, new pieces keep the previous value until one of them has no piece left (the specification states this, Completion timeout). Tags in quarantine do not count as using a value. At the top level `test_read_timeout.test_third_value_after_both_quarantined` writes a third value with only quarantined tags left, and `test_wheel.test_two_wheels_and_a_third_value` checks a third value with pieces outstanding on the timer wheel alone.
- A completion that arrives after its timed-out tag has left quarantine can meet a reused tag. The design and the tag model assume a far completer never answers more than one timeout period late.
- After a run of posted writes dropped behind a stalled write, the ordering retire pointer moves one number per cycle, so reads and completions behind them can wait up to 63 cycles longer than needed. Normal in-order retirement has no lag.
- The answer budget takes a read's cost back when its first completion has started and its data has been read out, a few beats before the last completion has left TX. Reads of a failed side never hand their cost back, and that side's budget is cleared by its function reset instead.
- The formal proofs run at small sizes. Ordering in `tnb_ord` is proved only with smaller queues and arrival numbers than the package gives, and under stamp windows for reads and for completions without the bypass bit. rx is proved to stamp reads and completion parts with exactly the count of writes it has numbered, which settles the read window, but the completion window is checked through rx and the tag tracker only to depth 18 at 4 tags (bounded), and the room in the queues and the other input rules of the ordering proof are asserted in simulation only. Reading the RTL shows that the completion window can be broken. A whole read waits behind every lower head tag in the descriptor pick, so a burst of timeouts can hold its descriptor while writes arrive on the same RX stream, and after more than about 120 expiries its stamp can fall 64 or more numbers behind, where `tnb_ord` reads it as ahead and holds the completion until further writes retire. This was found by reading the RTL, and `test_read_stamp_wait` could not build it from the ports. The ordering proof allows a completion stamp to trail by less than half the ring, the most the queue compares without ambiguity. That a first piece is issued only on a tag whose read is free is proved at 4 tags only, at 128 tags one answer per read is proved given that rule and checked without it to depth 10 (bounded), and the rules of the egress, the buffer and the emission that these proofs assume are asserted in simulation only. The egress TX order and framing are checked to depth 13 and the receive outcomes to depth 18 (bounded), because k-induction fails in its induction step and the invariants it needs were not written. Of the egress only the credit gate and the TX unit are proved, and `tnb_npt_buf` and the emission have no proofs of their own (doc/verification.rst, Formal).
- After a recall the emission finishes the completion it is reading from the buffer (up to four line reads) before it drops it, and a read answered by a timeout before the event keeps the `ALL_ONES` mode it had when its answer was taken.
- The reference model follows the rule for requests behind an Initiate Function Level Reset write (interface specification, Containment, Events), and the sweeps of `test_cont_corners` go through it. It cannot see when a request leaves the receive pipeline, so it accepts a BAR0 read or refused request taken behind the write either completed once after the reset or dropped, and a write behind it to `CONT_CAUSE` or `CONT_DROPPED` leaves the event record or the count open until software clears it (no test sends one). `test_cont_flr_queue` queues reads across the reset.
- The reference model decides a far completion in the cycle RX takes its header, from the state of that cycle, so a completion taken after a function reset of its side is judged with the reset Max_Payload_Size. It cannot see the cycle in which the function reset begins, so it takes a completion whose header RX takes in the three cycles after an FLR input rises or an Initiate Function Level Reset completion starts as discarded in the receive pipeline, and a completion dropped before the tag tracker leaves its piece to time out.
- The controller model never sends a non-posted TLP on a grant received before a function reset of its side (Reset). When the reset begins it withdraws those it had queued and one on the port not yet taken, and tells its host that no completion will come. A count of more than 32 unused grants fails the test, and `test_cont_flr_queue` saw at most 32 with more reads queued across the reset than there are grants. The function reset that an egress stall starts is not seen at the ports, so the controller keeps its unused grants across it, as the bridge does (Reset).
- A stranded read's drop release waits until no release of any kind has left the head for three cycles. A host whose reads are answered at about one release per cycle could hold it off and delay the end of the flush and the re-arm. This was found by reading the RTL and has not been seen in a test.
- `tnb_cont` orders an arm write, a record clear and a `CONT_DROPPED` write with an event by a fixed lag of five cycles from the RX handshake of the write's last beat to its pulse at `tnb_cont` (`CONT_WRITE_LAG`). The lag is asserted at the top in every simulation (`a_a_cont_write_lag`, `a_b_cont_write_lag`), and a stage added on that path must change the value.
- The reference model takes an event in the cycle its input changes, two cycles before the bridge acts on it, so a peer write that reaches the head of its queue in between is kept by the bridge and expected dropped by the model. No test places a peer write there. The scoreboard marks every read of a side in FLR as ended, even one whose answer had begun, and it allows one TLP more after an event than the specification when `tready` is high. `test_cont_after_event.test_pieces_after_requester_event_tx_ready` checks that bound on its own.
- The reference model misses a far completion that an FLR discards in the receive pipeline, so the later parts of that read fail the Lower Address check at the bridge, which logs them (cause 9) while the model does not expect it. `test_reset_edges` therefore holds the failed side's far completions around each FLR.
- Probes at the ports found points the specification leaves open, where the tests accept either outcome: the cycle by which the writes that an event drops are counted, against a `CONT_DROPPED` clear taken at or after the event; the time from a peer write leaving the receive pipeline to reaching the head of its queue; the cycle by which the event interrupt of a second side to fail must start; which waiting header is still sent on a TX whose credit returns within a few cycles of a link down, hot reset or FLR; and the containment bound when the live side's completion credit comes late.
- The scoreboard leaves Transactions Pending (Device Status bit 21) open in configuration reads, because the model decodes a read before it knows when the pieces leave TX. Only `test_config.test_transactions_pending_while_a_piece_is_outstanding` checks the bit.
- `make synth` times the full design only before placement, with no wire parasitics, no hold and no fast corner (+195.1 ps on the RTL of commit cce739c). Its synthesis step took 5,520 s of CPU time, nearly all in abc. Input ports still reach deep logic: `i_a_hot_reset` reaches the data credit sums of `tnb_egr` through 23 cells. The architecture wants an input port to reach only a shallow gate and flops. Layout figures are listed by unit in doc/synthesis.rst (Layout results).
- The test stage of `.ci/run` alone is past the ten minutes that CI first aimed at. The whole run took 2,014 s (34 minutes) on commit 2871156, 319 passed, none failed, three skipped, on a machine that was also running a layout, past the half hour that CI aims at with coverage and formal. In that run `test_cont_answer_sweep`, the longest module, took 576 s of the 900 s wall-clock limit of a module.
- `test_read_stamp_wait` answers one read of 128 while the other 127 time out at T = 1 us, then sends 40 to 100 one-beat writes behind its completion on the same RX stream. At these sizes the answer was never held for long. In `make test` it started 23 or 24 cycles after its completion, or 31 to 33 cycles after a held completion credit returned with 70 or 100 writes past it, and in `test_stamp_wait_70_writes_mid_timeouts` a real completion held in the descriptor pick behind synthesized answers reached `tnb_ord` 6 numbers behind the write numbering. No test reached a lag of 64, where the hold described in the formal line above would begin, because one-piece reads time out at most 18 to a wheel step (doc/verification.rst, Completion behind a burst of timeouts).
