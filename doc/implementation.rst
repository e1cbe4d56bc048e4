Implementation
==============

Caroni-LDPC is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK at 600 MHz (1667 ps, the ASAP7 time unit being the picosecond). One
flow configuration (``syn/config.mk``) and one set of constraints
(``syn/constraints.sdc``) serve every block. The top module and the lane count
are parameters of the run, so the full design, a single decoder core and the
shared units are built from the same files.

Two make targets drive the flow:

- ``make synth`` synthesizes the full-size design, times the netlist at the
  slow corner, and counts the cells of each build (``SYNTH_BUILDS``).
- ``make pnr`` places and routes blocks one by one through detailed routing
  and times them at the slow and fast corners with extracted parasitics. The
  decoder core is routed at a reduced ``LANES`` because a 256-lane core does not
  route within the memory of a 24 GB machine.

Setup
-----

The flow must be installed and ``FLOW_HOME`` must point at its ``flow``
folder. Yosys (with the slang front end) and OpenROAD must be on ``PATH``.
Platform files are read from ``$FLOW_HOME/platforms/asap7`` at run time and are
never copied into the repository. A check that cannot run (missing tool, file
list or source) ends with a ``FAIL`` line.

Running
-------

Both scripts take the build folder as their only argument (``build/synth``
and ``build/pnr`` from make) and read the run selection from the environment.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``DESIGN``
     - ``crn_top``
     - top module synthesized by ``make synth``
   * - ``LANES``
     - 256
     - lanes per decoder core, passed to the top module as a parameter
   * - ``FILELIST``
     - ``rtl/crn_top.f`` (``rtl/core/core.f`` for ``crn_dec_core``)
     - source list, one path a line relative to the repository
   * - ``PATH_COUNT``
     - 10
     - paths and register groups listed in the synthesis summary
   * - ``SYNTH_BUILDS``
     - ``default no_encoder no_arq no_stats``
     - builds of ``crn_top`` synthesized by ``make synth``, each with one
       option off by top-level parameter. Only the default build is timed,
       and the cell counts of all of them go to ``cells.txt``
   * - ``PNR_BLOCKS``
     - the core at 32 lanes and every shared unit
     - blocks laid out by ``make pnr``, each as ``module`` or ``module:LANES``
   * - ``PNR_TIMEOUT_HOURS``
     - 4
     - limit for the flow of one block, after which the block fails

For example, the decoder core alone at full size is timed with::

   DESIGN=crn_dec_core LANES=256 syn/run_synth.sh build/synth

and a single block is laid out with::

   PNR_BLOCKS=crn_dec_core:32 make pnr

The default block list is the decoder core at 32 lanes followed by
``crn_ctrl``, ``crn_dma_rd``, ``crn_dma_wr``, ``crn_code_table``,
``crn_code_store``, ``crn_ingress``, ``crn_dispatch`` and ``crn_rob``, each at
its default parameters. The blocks run one after another to keep the memory
of the run within the machine.

Every run writes ``result.txt`` in its build folder with one ``PASS`` or
``FAIL`` line per block. ``make synth`` fails when the worst setup slack at the
slow corner is negative. ``make pnr`` fails a block that has an unrouted net, a
router DRC violation, or negative setup or hold slack at either corner.

Flow configuration
------------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL uses SystemVerilog packages and packed structs
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - logic is mapped once, by the flow's own ABC pass against the Liberty
       cells
   * - ``ADDER_MAP_FILE``
     - empty
     - adders go through the generic mapping
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - optimization at the slow corner, sign-off at both
   * - ``CORE_UTILIZATION``
     - 40 percent
     - room for the RAM macros and their halos
   * - ``PLACE_DENSITY``
     - 0.60
     - platform default
   * - ``MACRO_PLACE_HALO``
     - 2 by 2 um
     - keeps standard cells clear of macro pins

The flow refuses arrays over 4,096 bits, so the RAM wrappers
(``crn_ram_1p`` and ``crn_ram_1r1w``) tile larger arrays onto the platform
``fakeram7`` and ``fakeregfile`` macros. All twelve shapes the wrappers can pick
are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. Their Liberty views
are single-corner, so the same views are used at both corners.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``clk``
     - 1667 ps, ideal with 350 ps latency before clock tree synthesis
   * - virtual clock ``clk_io``
     - 1667 ps with 350 ps latency, reference for every port delay
   * - input delay, maximum and minimum
     - 500 ps and 20 ps on every input except ``clk`` and ``rst_n``
   * - output delay, maximum and minimum
     - 500 ps and 0 ps on every output
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF

Every block port is driven or sampled by a flop in a neighbouring unit, so
each side gets 30 percent of the period. That flop hangs on the same clock
tree, so the port delays are taken from a virtual clock that carries the
expected insertion delay of the tree (350 ps, while the tree of a 32-lane core
spans 340 to 530 ps at the slow corner). If the ports were timed against the clock at the pin instead, every
input would receive a chain of hold buffers once the tree is built, and those
chains would then fail setup. The reset is handled in two ways:

- In ``crn_top``, ``rst_n`` comes straight from the pad and is released
  through ``crn_rst_sync``, so the port is a false path. This is the only
  timing exception.
- Every other block receives the synchronized reset, which is timed as
  recovery and removal with the same budget as a data input.

Before placement the reset is one unbuffered net to every flop, so the
synthesis timing run disables recovery and removal checks and times data pins
only. The layout run times them.

Results
-------

The synthesis summary (``summary_<module>_lanes<LANES>.txt``) gives the cell
count and two sets of figures at the slow corner, both with an ideal clock and
no wire load. The first is for the netlist as synthesized. Synthesis leaves
nets of high fanout (RAM enables in particular) on small drivers, so the
second set is taken after ``repair_design``, the slew and load repair that the
floorplan step also runs, and ``make synth`` judges that second set. Each set
lists the worst slack, the total negative slack, the worst paths, and the
worst path of each register group among the 5,000 worst endpoints, with the
logic levels between the launching flop or port and the endpoint.

.. list-table::
   :header-rows: 1

   * - block
     - ``LANES``
     - target
     - cells
     - WNS WC (ps)
     - TNS WC (ps)
     - WNS BC (ps)
     - result
   * - ``crn_dec_core``, as synthesized
     - 256
     - ``make synth`` with ``DESIGN=crn_dec_core``
     - 357,958
     - -528.6
     - -5,249.4
     - not timed
     - 40 failing endpoints
   * - ``crn_dec_core``, after ``repair_design``
     - 256
     - ``make synth`` with ``DESIGN=crn_dec_core``
     - 357,958
     - 0 (worst slack +480.8)
     - 0
     - not timed
     - pass
   * - ``crn_dec_core``, routed
     - 32
     - ``make pnr``
     - 52,262 after synthesis
     - not measured
     - not measured
     - not measured
     - detailed routing not yet completed
   * - ``crn_top``
     - 256
     - ``make synth``
     - not finished
     - not measured
     - not measured
     - not measured
     - see Full design below
   * - ``crn_stats``
     - not used
     - ``make synth`` with ``DESIGN=crn_stats``
     - 31,938
     - 0 (worst slack +292.8)
     - 0
     - not timed
     - pass, as synthesized
   * - ``crn_enc_core``, as synthesized
     - 64
     - ``make synth`` with ``DESIGN=crn_enc_core``
     - 73,200
     - 0 (worst slack +501.7)
     - 0
     - not timed
     - pass, as synthesized
   * - ``crn_enc_core``, as synthesized
     - 256
     - ``make synth`` with ``DESIGN=crn_enc_core``
     - 301,788
     - 0 (worst slack +439.3)
     - 0
     - not timed
     - pass, as synthesized

Full design
-----------

``make synth`` of the full default ``crn_top`` (four 256-lane cores, about 1.5
million cells by the core's own count) did not finish on the 24 GB machine
that is shared with the other builds and simulations of the project. The
first run was ended by the kernel's out-of-memory killer after 38 minutes in
the Yosys step (``1_2_yosys``, in the memory mapping passes), with a peak of
2.4 GB for Yosys itself while the machine as a whole had run out of memory.
A second run at the lowest scheduling priority received 76 seconds of CPU
time in 56 minutes, had not left the elaboration passes, and was stopped. So there are no cell, area or timing
figures for ``crn_top`` yet, and the per-build cell counts of ``make synth``
have not been measured. You need a machine with the memory to itself for this
run.

The per-unit figures that did finish are the decoder core above
(``DESIGN=crn_dec_core``) and the statistics unit (``DESIGN=crn_stats``,
31,938 cells and 5,277 um2 for 72 counters of 48 bits with their snapshots,
about 6,900 flops). Its worst path at the slow corner, as synthesized, runs from the completion
status input (``rob_stats_rec``, 500 ps input delay) through the status
compare and the low-half adder of a decode-failure counter into its snapshot
(``g_ring[0].u_failed.snap_low_q[23]``), 14 logic levels with +292.8 ps of
slack.

The encoder core (``DESIGN=crn_enc_core``) synthesizes at 256 lanes to
301,788 cells and 36,780 um2, most of it the eight rotators and the 32
row-sum registers of 256 bits. Its worst path as synthesized runs from the
column input's valid to the code table read enable (4 logic levels,
+439.3 ps), and the worst path into the datapath runs from the table slots
into the first stage of a rotator (13 levels, +560.3 ps). At 64 lanes it is
73,200 cells with +501.7 ps. The rest of the transmit path (intake, table,
rate matcher and egress) has not been synthesized on its own.

Decoder core timing
-------------------

The core was synthesized twice at 256 lanes with
``DESIGN=crn_dec_core LANES=256 make synth``. Both runs have the issue
register of ``crn_check_issue``, in which the column hazard of the waiting
entry is looked up a cycle ahead with that cycle's scoreboard set and clear
forwarded, and every first-phase and unload read leaves from a register (see
the microarchitecture guide, Check pipeline timing). The former worst path,
from the sequencer's entry through the hazard checks to the channel RAM
enables (-476.1 ps), is gone in both.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - worst slack as synthesized (ps)
     - failing endpoints
     - worst slack after ``repair_design`` (ps)
   * - commit ``9813e01``
     - 359,686
     - -151.2
     - 129
     - +323.1
   * - commit ``e29e8d7``
     - 357,958
     - -528.6
     - 40
     - +480.8

In the first run the failing paths went from the commit point of iteration
control through the second phase's accumulator write enable to the
scoreboard's pending bits (-151.2 ps, 20 levels) and fresh bits (-117.7 ps),
and from the unload read flag to the channel RAMs (-13.8 ps). Commit
``e29e8d7`` removed them: the commit test uses two bits of the iteration
difference, because entries in flight are at most one iteration from the
commit point (an assertion of the second-phase checker compares it with the
full test), the write enable is built apart from the widely loaded stage
advance, and the decode and unload read columns are zero while idle and
merged by an OR. The second run shows those paths positive, but the second
phase's issue into the layer buffer is now worse than in the first run.

The table gives the worst path ending in each unit in the second run, as
synthesized, from the summary's per-unit list (the 20,000 worst endpoints).

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - slack (ps)
     - levels
   * - ``u_check_pipe.u_update``
     - ``u_check_pipe.ctl_p5`` (place, end of layer)
     - ready entry count
     - -528.6
     - 18
   * - ``u_core_mem.u_lbuf_ram``
     - ``u_check_pipe.ctl_p5``
     - layer buffer read-fresh flag and macro read enables
     - -253.6
     - 14
   * - ``u_core_mem`` (channel RAMs)
     - ``unload_rd_col_p1``
     - channel macro addresses
     - +47.0
     - 4
   * - ``u_check_pipe``
     - layer buffer write pointer
     - layer buffer write pointer
     - +122.4
     - 3
   * - ``u_check_pipe.u_issue``
     - ``u_check_pipe.u_update`` iteration of stage 3
     - column hazard flag
     - +476.9
     - 14
   * - ``u_core_mem.u_acc_ram``
     - ``unload_rd_p1``
     - accumulator RAM read-fresh flag
     - +522.4
     - 2
   * - ``crn_dec_core`` own logic
     - channel macro outputs
     - copy parity event register
     - +555.8
     - 18
   * - ``u_iter_ctrl``
     - popcount bank register
     - unsatisfied count
     - +661.1
     - 19
   * - ``u_core_mem.u_msg_ram``
     - ``u_check_pipe.u_issue.msg_words_q``
     - message macro addresses (sweep)
     - +697.3
     - 14
   * - ``u_layer_seq``
     - input ``disp_core_kill``
     - prefetch buffer
     - +721.1
     - 9
   * - ``u_iter_ctrl.u_unsat_count``
     - popcount group sums
     - popcount total
     - +724.1
     - 18
   * - ``u_check_pipe.u_issue.u_scoreboard``
     - ``u_check_pipe.u_issue.iter_p0``
     - pending bits
     - +750.9
     - 16
   * - ``u_check_pipe.u_update.u_inv_shift``
     - ``job_q`` (Z)
     - first shifter stage
     - +756.5
     - 18
   * - ``u_check_pipe.u_fwd_shift``
     - ``job_q`` (Z)
     - first shifter stage
     - +771.0
     - 17

The remaining negative paths start at the first phase's stage 5, where the
end of a layer adds the layer's entry count (place plus one) to the second
phase's ready count. The sum is tested for zero to issue a layer buffer read,
so two adders sat in front of the read enable, which fans out to every layer
buffer macro, and in front of the count register. The last core commit of
this release tests for zero without the sum (the count register is nonzero,
or a layer ends in this cycle). It passes the decoder-core suite with the same
cycle counts, but it has not been synthesized, so the figures above are those
of ``e29e8d7``. Registering the layer buffer read, the rest of the fix, is not
made.
