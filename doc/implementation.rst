Implementation
==============

Caroni-LDPC is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK at 600 MHz (1667 ps, the ASAP7 time unit being the picosecond). One
flow configuration (``syn/config.mk``) and one set of constraints
(``syn/constraints.sdc``) serve every block. The top module and the lane count
are parameters of the run, so the full design, a single decoder core and the
shared units are built from the same files.

Three make targets drive the flow:

- ``make synth`` synthesizes the full-size design, times it at the slow
  corner, and counts the cells of each build (``SYNTH_BUILDS``). The decoder
  core and the encoder core are synthesized once on their own and enter
  ``crn_top`` as timing models (see Hierarchical synthesis).
- ``make pnr`` places and routes blocks one by one through detailed routing
  and times them at the slow and fast corners with extracted parasitics. The
  decoder core and the encoder core are routed at a reduced ``LANES``.
- ``make gls`` simulates the synthesized netlists of ``crn_ctrl`` and of the
  decoder core at a reduced ``LANES`` in Icarus, from an unknown state with
  only the reset applied.

None of them runs in CI. A run of ``make synth`` or of a block over about
30,000 cells in ``make pnr`` needs the machine's memory to itself.

Setup
-----

The flow must be installed and ``FLOW_HOME`` must point at its ``flow``
folder. Yosys (with the slang front end), OpenROAD and, for ``make gls``,
Icarus Verilog must be on ``PATH``. Platform files are read from
``$FLOW_HOME/platforms/asap7`` at run time and are never copied into the
repository. A check that cannot run (missing tool, file list, source, netlist
or report) ends with a ``FAIL`` line.

Running
-------

The scripts take the build folder as their only argument (``build/synth``,
``build/pnr`` and ``build/gls`` from make) and read the run selection from the
environment.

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
     - lanes per decoder core, passed to every module that has the parameter
   * - ``FILELIST``
     - ``rtl/crn_top.f`` (``rtl/core/core.f`` for ``crn_dec_core``)
     - source list, one path a line relative to the repository
   * - ``HIER_BLOCKS``
     - ``crn_dec_core crn_enc_core`` for ``crn_top``, none otherwise
     - modules synthesized on their own and used as timing models
   * - ``PATH_COUNT``
     - 10
     - paths and register groups listed in the synthesis summary
   * - ``SYNTH_BUILDS``
     - ``default no_encoder no_arq no_stats``
     - builds of ``crn_top`` synthesized by ``make synth``, each with one
       option off by top-level parameter. Only the default build is timed,
       and the cell counts of all of them go to ``cells.txt``
   * - ``PNR_BLOCKS``
     - every shared unit, the encoder units and both cores at 32 lanes
     - blocks laid out by ``make pnr``, each as ``module`` or ``module:LANES``
   * - ``PNR_TIMEOUT_HOURS``
     - 4
     - limit for the flow of one block, after which the block fails
   * - ``FLOW_CORES``
     - the machine's core count
     - threads of each flow run, fewer to share the machine
   * - ``GLS_LANES``, ``GLS_CASE``
     - 32, ``z16_clean``
     - lanes of the decoder core netlist and the reference model vector it
       decodes in ``make gls``

For example, the decoder core alone at full size is timed with::

   DESIGN=crn_dec_core LANES=256 syn/run_synth.sh build/synth

and a single block is laid out with::

   PNR_BLOCKS=crn_dec_core:32 make pnr

The default block list of ``make pnr`` is ``crn_ctrl``, ``crn_stats``,
``crn_dma_rd``, ``crn_dma_wr``, ``crn_code_store``, ``crn_code_table``,
``crn_ingress``, ``crn_arq_combine``, ``crn_dispatch``, ``crn_unload``,
``crn_rob``, ``crn_enc_in``, ``crn_enc_table``, ``crn_enc_out``, and the
encoder core and decoder core at 32 lanes, each unit at its default
parameters. The core checks that ``LANES`` is a multiple of 32, so 32 is its
smallest size. The blocks run one after another to keep the memory of the run
within the machine.

Every run writes ``result.txt`` in its build folder with one ``PASS`` or
``FAIL`` line per block. ``make synth`` fails when the worst setup slack at the
slow corner is negative after ``repair_design``, in ``crn_top`` or in a block
below it. ``make pnr`` fails a block that has an unrouted net, a router DRC
violation, or negative setup or hold slack at either corner.
``syn/pnr_table.sh build/pnr`` writes one line per laid-out block from its
summary: cells, area, utilization, setup WNS and TNS and hold WNS at both
corners, router DRC count and verdict.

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
   * - ``SKIP_CTS_REPAIR_TIMING``, ``POST_CTS_TCL``
     - 1, ``syn/cts_port_latency.tcl``
     - the port clock latency is set from the built tree before the timing
       repair that follows clock tree synthesis (see Constraints)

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
     - 1667 ps, reference for every port delay. 350 ps latency before clock
       tree synthesis, the block's own tree delays after it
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
insertion delay of the tree. If the ports were timed against the clock at the
pin instead, every input would receive a chain of hold buffers once the tree
is built, and those chains would then fail setup.

Before the tree exists both clocks carry 350 ps. Once it is built, the hook
``syn/cts_port_latency.tcl`` reads the block's insertion delays at both
corners and gives ``clk_io`` the middle between the fast corner's earliest
and the slow corner's latest insertion. Inputs are most at risk of hold at
the slow corner and outputs at the fast one, so this splits the margin
between them. One value serves setup and hold, because a hold check takes the
capture clock's late latency, which for an output is the port clock's. The
hook then runs the timing repair that the flow runs after clock tree
synthesis. A fixed 350 ps fits only the tree of a 32-lane
core: ``crn_rob``, with a tree of 206 to 295 ps at the slow corner, had hold
violations on nearly every output, and clock tree synthesis stopped at the
resizer's buffer limit after 2,341 hold buffers.

The reset is handled in two ways:

- In ``crn_top``, ``rst_n`` comes straight from the pad and is released
  through ``crn_rst_sync``, so the port is a false path. This is the only
  timing exception.
- Every other block receives the synchronized reset, which is timed as
  recovery and removal with the same budget as a data input.

Before placement the reset is one unbuffered net to every flop, so the
synthesis timing run disables recovery and removal checks and times data pins
only. The layout run times them.

Hierarchical synthesis
----------------------

A flat synthesis of the default ``crn_top`` (about 1.5 million cells) did not
fit the memory of the shared 24 GB machine. ``make synth`` therefore
synthesizes each module of ``HIER_BLOCKS`` once at the run's ``LANES``, times
it on its own, and writes two views of the netlist after ``repair_design``:

- a Liberty timing model written by OpenSTA's ``write_timing_model`` at the
  slow corner, with the clock latency set to zero so that the top level adds
  its own latency once;
- an abstract of the same name (``syn/block_model.tcl``) with every port on
  the edge of a square sized for 40 percent utilization. It serves linking and
  timing only, because the top level is never placed from it.

Yosys then reads ``crn_top`` with those modules as black boxes
(``SYNTH_BLACKBOXES``). OpenROAD does not read parameter values on instances,
so the run script removes them from the block instances in the netlist, and
the models stand for the blocks at the run's ``LANES``. The four core
instances differ only in ``CORE_ID``, and the model of core 0 is used for all
four. OpenROAD then links the netlist against the models, and
``syn/synth_timing.tcl`` times the top level with the boundary arcs of every
block. A path through a block is timed as its arcs give it, so a path that
starts in one core and ends in another is timed from the first model's clock
to output arc to the second model's setup arc. The cells and area of a build
are those of the top level plus those of each block instance.

Gate-level runs
---------------

``make gls`` synthesizes ``crn_ctrl`` and the decoder core at ``GLS_LANES``
with ``syn/run_synth.sh``, and compiles each netlist in Icarus with the ASAP7
cell models of ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and RAM macro
models written by ``dv/gls/gen_macros.py``, whose contents and outputs start
unknown and whose outputs are unknown after a cycle without a read. Every flop
starts from X, and the testbenches drive every input to a known value and
apply only the reset.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``ctrl_known_in_reset``, ``ctrl_known_after_reset``
     - every control output of ``crn_ctrl`` (valids, readies, ring state and
       type, interrupt, register commands) is known during and after reset
   * - ``ctrl_reset_values``
     - ID, VERSION, FAULT_LIMIT and WATCHDOG read their reset values
   * - ``ctrl_ring_enable``
     - ring 0 is configured as RX_MEM, reads back, and runs
   * - ``ctrl_descriptor_fetch``
     - a PRODUCER write makes ring 0 read its descriptor at the ring base,
       and the returned descriptor is offered with index 0
   * - ``core_known_in_reset``, ``core_known_after_reset``
     - every control output of the core is known during and after reset
   * - ``core_decode``
     - the reference model vector ``GLS_CASE`` decodes to the model's
       iterations, convergence and unsatisfied count
   * - ``core_unload``
     - every column unloads with the model's decisions and the channel bits,
       without a parity fault, and the core is idle after the release

Synthesis results
-----------------

The synthesis summary (``summary_<module>_lanes<LANES>.txt``) gives the cell
count, the area and two sets of figures at the slow corner, both with an
ideal clock and no wire load. The first is for the netlist as synthesized.
Synthesis leaves nets of high fanout (RAM enables in particular) on small
drivers, so the second set is taken after ``repair_design``, the slew and load
repair that the floorplan step also runs, and ``make synth`` judges that second
set. Each set lists the worst slack, the total negative slack, the worst
paths, the worst path of each register group among the 5,000 worst endpoints
with the logic levels between the launching flop or port and the endpoint,
and the worst path ending in each unit among the 20,000 worst endpoints.

The units of the transmit path and the combiner were synthesized on their own
from the RTL of commit ``5bbe4e3``, with ``DESIGN=<module> LANES=256
syn/run_synth.sh``. Slack is as synthesized and equal after
``repair_design``.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - worst slack WC (ps)
     - worst path
   * - ``crn_arq_combine``
     - 9,000
     - 1,273
     - +547.3
     - ``dma_arq_rd_req_ready`` to the discard count, 14 levels
   * - ``crn_enc_in``
     - 30,424
     - 3,803
     - +144.0
     - ``ring_desc_valid[0]`` to ``enc_rob_alloc``, 12 levels
   * - ``crn_enc_table``
     - 82,219
     - 11,010
     - +540.1
     - ``core_tbl_rd_col`` to a slot RAM read register, 15 levels
   * - ``crn_enc_out``
     - 9,492
     - 1,186
     - +195.3
     - ``ring_aborting[3]`` to ``out_core_ready``, 11 levels
   * - ``crn_ctrl``
     - 53,346
     - 7,484
     - +271.7
     - ``rob_cq_ring[2]`` to the completion queue write state, 17 levels

Most of ``crn_enc_table`` is its slot RAMs, each at most 4,096 bits and so
built from flops by the RAM wrapper.

Decoder core timing
-------------------

The decoder core at 256 lanes was synthesized with
``DESIGN=crn_dec_core LANES=256 make synth`` from commit ``5bbe4e3``, and again
as the core block of the hierarchical ``make synth`` of this release, with the
same figures.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - area (um2)
     - worst slack as synthesized (ps)
     - failing endpoints
     - worst slack after ``repair_design`` (ps)
   * - commit ``9813e01``
     - 359,686
     - not recorded
     - -151.2
     - 129
     - +323.1
   * - commit ``e29e8d7``
     - 357,958
     - not recorded
     - -528.6
     - 40
     - +480.8
   * - commit ``5bbe4e3`` and this release
     - 359,900
     - 95,173
     - +46.5
     - 0
     - +480.8

In commit ``e29e8d7`` the worst paths ran from the first phase's end-of-layer
stage (``ctl_p5``) through the second phase's ready count, two adders and a
zero test, into the ready count (-528.6 ps, 18 levels) and the layer buffer
read enables (-253.6 ps, 14 levels). Commit ``5bbe4e3`` tests for zero without
the sum (the count register is nonzero, or a layer ends in this cycle), which
takes both adders out of the read enable. The second phase's issue into the
layer buffer is now positive as synthesized: the worst path ending in
``u_check_pipe.u_update`` is the layer buffer read pointer's increment
(+94.4 ps, 3 levels), and the worst path into the layer buffer macros is the
read address (+438.8 ps, 1 level). So the layer buffer read was not
registered. A registered read would have to decide the read a cycle before
the second phase's stall is known, and a word read in a stalled cycle would
have to be dropped and read again.

The worst path ending in each unit, as synthesized (``make synth``,
``summary_crn_dec_core_lanes256.txt``, 20,000 worst endpoints):

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - slack (ps)
     - levels
   * - ``u_core_mem`` (channel RAMs)
     - ``unload_rd_col_p1``
     - channel macro addresses
     - +46.5
     - 4
   * - ``u_check_pipe.u_update``
     - layer buffer read pointer
     - layer buffer read pointer
     - +94.4
     - 3
   * - ``u_check_pipe``
     - layer buffer write pointer
     - layer buffer write pointer
     - +122.4
     - 3
   * - ``u_check_pipe.u_issue.u_scoreboard``
     - ``u_check_pipe.u_update`` iteration of stage 3
     - pending bits
     - +127.0
     - 11
   * - ``u_check_pipe.u_issue``
     - ``u_check_pipe.u_update`` iteration of stage 3
     - fresh bits
     - +129.6
     - 11
   * - ``u_core_mem.u_lbuf_ram``
     - layer buffer read pointer
     - layer buffer macro read address
     - +438.8
     - 1
   * - ``u_core_mem.u_acc_ram``
     - ``u_check_pipe.u_update`` iteration of stage 3
     - accumulator macro write enable
     - +481.9
     - 6
   * - ``crn_dec_core`` own logic
     - channel macro outputs
     - copy parity event register
     - +605.1
     - 17
   * - ``u_core_mem.u_msg_ram``
     - ``u_check_pipe.u_issue.msg_words_q``
     - message macro addresses (sweep)
     - +694.7
     - 13
   * - ``u_layer_seq``
     - input ``disp_core_kill``
     - request credit
     - +714.4
     - 11
   * - ``u_check_pipe.u_update.u_inv_shift``
     - ``job_q`` (Z)
     - first shifter stage
     - +779.7
     - 18
   * - ``u_iter_ctrl``
     - ``u_check_pipe.u_update.ctl_q3``
     - converged flag
     - +783.8
     - 15
   * - ``u_iter_ctrl.u_unsat_count``
     - popcount group sums
     - popcount total
     - +805.7
     - 16
   * - ``u_check_pipe.u_fwd_shift``
     - ``job_q`` (Z)
     - first shifter stage
     - +827.5
     - 18

After ``repair_design`` the worst path runs from ``load_core_valid`` to the
channel RAM wrapper's read flag (+480.8 ps, 5 levels).

Decoder core area
-----------------

One 256-lane core is 359,900 cells and 95,173 um2, against the architecture's
estimate of 110,000 to 150,000 cells. The table divides the cells of that
netlist by unit. Flops and macros are counted by their instance names, and
each logic cell is given to the unit of the registers, macros or ports it
drives, so logic shared by two units counts once, in the unit that most of
its loads belong to. The count was taken from the synthesized netlist of
``make synth`` with a short script that is not part of the repository.

.. list-table::
   :header-rows: 1

   * - unit
     - job
     - cells
     - flops
     - macros
   * - ``u_check_pipe.u_update``
     - second phase: layer buffer check, new messages and sums, row-state
       queue, message assembly and write queue
     - 93,578
     - 13,266
     - 0
   * - ``u_check_pipe.u_fwd_shift``
     - forward rotation, 8 bits a lane
     - 81,056
     - 6,664
     - 0
   * - ``u_check_pipe``
     - first phase: parity checks, lane arithmetic, row totals, layer buffer
       word
     - 70,461
     - 10,184
     - 0
   * - ``u_check_pipe.u_update.u_inv_shift``
     - inverse rotation, 6 bits a lane
     - 62,596
     - 5,128
     - 0
   * - ``crn_dec_core``
     - job, load, unload, copy port, sweep, fault and log events
     - 19,705
     - 1,519
     - 0
   * - ``u_core_mem.u_msg_ram``
     - message RAM, write parity and output hold register
     - 10,774
     - 2,081
     - 9
   * - ``u_core_mem.u_lbuf_ram``
     - layer buffer RAM, write parity and output hold register
     - 4,197
     - 2,109
     - 33
   * - ``u_check_pipe.u_issue``
     - issue register, hazard checks
     - 3,562
     - 281
     - 0
   * - ``u_layer_seq``
     - layer sequencer and prefetch
     - 3,451
     - 642
     - 0
   * - ``u_core_mem.u_acc_ram``
     - accumulator RAM, write parity and output hold register
     - 3,107
     - 1,561
     - 25
   * - ``u_check_pipe.u_issue.u_scoreboard``
     - column scoreboard
     - 2,779
     - 768
     - 0
   * - ``u_core_mem.g_chan[*].u_chan_ram``
     - three channel buffers
     - 2,404
     - 1,563
     - 27
   * - ``u_iter_ctrl.u_unsat_count``
     - unsatisfied-check popcount
     - 1,707
     - 91
     - 0
   * - ``u_iter_ctrl``
     - iteration control
     - 523
     - 58
     - 0

The two rotators (144,000 cells, 40 percent) and the lane arithmetic of the
two phases (164,000 cells with their pipeline registers) scale with the 256
lanes, and the architecture's estimate is below what these alone need. The
rotators must stay two barrels wide, one for the shift down by s and one for
the shift up by z - s, because Z need not be a power of two. What is larger
than its job needs:

- The RAM wrappers keep a copy of the last word read (``ram_rdata_hold_q``),
  7,314 flops and as many multiplexers in the core. The copy of the message
  RAM (2,081 flops) serves no reader, because the first phase and the parity
  sweep both take the word in the cycle after the read. The channel and
  accumulator copies are used by the unload while its output waits, and the
  layer buffer copy by the second phase while it stalls. Removing the message
  RAM's copy needs an option of the shared wrapper and was not made.
- Each rotator registers both barrels after their low levels (2 x 2,048 flops
  in the forward rotator, 2 x 1,536 in the inverse one) and then the selected
  result again. A single register after the select would save 3,584 flops but
  changes the pipeline's latency, and was not made.
- The row-state queue of the second phase (4 layers of 768 bits) and the
  message write queue (2 words of 2,048 bits) are flops. With the macro
  shapes of the platform each would take more area as macros, so they stay.
- At 32 lanes a channel buffer word is 65 bits, so each of the three buffers
  takes two 128x64 macros, the second for one bit.

Full design
-----------

``make synth`` of the default ``crn_top`` at 256 lanes (RTL of commit
``5bbe4e3`` with the scripts of this release) gives the figures below, at the
slow corner with an ideal clock and no wire load. The cores enter as timing
models of their repaired netlists.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 2,215,202: 473,814 in the top level, 4 x 359,900 in the decoder
       cores, 301,788 in the encoder core
   * - area
     - 509,207 um2
   * - worst slack as synthesized
     - -175,887.0 ps (8 failing endpoints, TNS -1,363,376 ps)
   * - worst slack after ``repair_design``
     - -43,407.1 ps (8 failing endpoints, TNS -336,107 ps)
   * - worst slack of every other endpoint
     - +67.2 ps, as synthesized and after ``repair_design``
   * - verdict
     - ``FAIL synth crn_top LANES=256``

The 8 failing endpoints are the record status bits 40 to 43 and 56 to 59 of
the dispatcher's buffer table (``u_dispatch.u_bufs.buf_rec_status_q``), whose
next state is computed from the synchronized reset, the output of
``u_rst_sync``. That net drives every flop of the top level and the reset of
every core, and stays unbuffered until placement builds its tree, so a data
path from it cannot be timed meaningfully at synthesis. ``repair_design`` does not build that
tree. The synthesis timing run disables recovery and removal for the same
reason, but a data path from the reset is timed like any other. Either the
buffer table stops using the reset as data or the path needs a timing
exception with that reason, and neither was made.

The worst path ending in each unit, after ``repair_design``
(``summary_crn_top_lanes256.txt``, 20,000 worst endpoints):

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - slack (ps)
     - levels
   * - ``u_dispatch.u_bufs``
     - synchronized reset
     - buffer record status
     - -43,407.1
     - 7
   * - ``u_ctrl.u_fault_log``
     - time stamp counter
     - time stamp counter, bit 47
     - +67.2
     - 25
   * - ``u_code_table``
     - ring state
     - previous generation
     - +139.0
     - 31
   * - ``u_dma_wr``
     - split length
     - split address
     - +180.1
     - 26
   * - ``u_dispatch.u_cores`` (watchdogs)
     - watchdog limit register
     - watchdog count
     - +187.9
     - 25
   * - ``g_core[*].u_core`` (model inputs)
     - watchdog limit register
     - ``disp_core_start_valid``
     - +198.1
     - 25
   * - ``g_stats.u_stats``
     - watchdog limit register
     - fault counter snapshot
     - +205.5
     - 24
   * - ``g_arq.u_arq_combine``
     - de-rate-matcher column length
     - discard count
     - +231.8
     - 26
   * - ``crn_top`` outputs
     - de-rate-matcher column length
     - ``rx_tready``
     - +235.5
     - 17
   * - ``u_ingress.u_derate``
     - column length
     - next base
     - +246.8
     - 27
   * - ``u_dma_rd``
     - split length
     - split address
     - +252.3
     - 25
   * - ``u_rob``
     - head slot
     - read index
     - +252.6
     - 25
   * - ``u_ctrl.u_ring_mgr``
     - ring state
     - fetch index
     - +253.7
     - 28
   * - ``u_ctrl.u_regs``
     - register address
     - ring descriptor base
     - +258.6
     - 27
   * - ``u_dispatch.u_copy``
     - ring state
     - source rotation
     - +266.6
     - 27
   * - ``u_ctrl.u_cq``
     - completion ring
     - completion write request
     - +293.9
     - 26
   * - ``g_encoder.u_encoder.u_out``
     - column index
     - keep mask
     - +299.3
     - 28
   * - ``u_unload``
     - erased count
     - erased count
     - +328.3
     - 23
   * - ``u_ctrl.u_irq``
     - coalescing timer
     - interrupt status
     - +374.9
     - 25
   * - ``g_encoder.u_encoder.u_in``
     - job
     - information length
     - +381.0
     - 26
   * - ``u_dispatch.u_admit``
     - ring state
     - bad descriptor flag
     - +414.7
     - 25
   * - ``u_code_table.u_check``
     - staged parameters
     - information length
     - +449.7
     - 24
   * - ``g_encoder.u_encoder.u_table``
     - entry position
     - slot RAM flops
     - +455.7
     - 25
   * - ``u_ingress``
     - de-rate-matcher column length
     - status
     - +479.9
     - 22
   * - ``u_code_store``
     - window write flag
     - corrected count
     - +499.8
     - 24
   * - ``g_encoder.u_encoder.u_core`` (model input)
     - job
     - ``in_core_valid``
     - +500.6
     - 15

The level counts after ``repair_design`` include the buffers it inserts.

Layout results
--------------

``make pnr`` was run on ``crn_arq_combine`` and ``crn_rob`` to the end, and on
``crn_dma_rd`` and ``crn_dma_wr`` into clock tree synthesis and global
routing, two blocks at a time on 2 threads each (``FLOW_CORES=2``) beside the
other builds of the machine. Both routed blocks were laid out with an earlier
form of the port clock hook that gave ``clk_io`` a separate setup latency, and
each failed hold at the fast corner on its outputs, because a hold check takes
the capture clock's late latency (``crn_arq_combine`` -24.4 ps, TNS
-7,922.8 ps; ``crn_rob`` -36.9 ps, TNS -8,590.0 ps). The table gives their
routed layouts timed again by ``syn/pnr_timing.tcl`` with the single latency of
the present hook (155.6 ps and 218.3 ps), which is the constraint the present
flow repairs against. Their timing repair was done against the earlier
constraint, so ``crn_rob`` keeps outputs (``rob_filler_ready``,
``rob_ring_empty``, ``rob_ring_count``) with hold slack down to -4.9 ps at the
fast corner (TNS -33.5 ps).

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - util.
     - WNS WC (ps)
     - TNS WC (ps)
     - WNS BC (ps)
     - TNS BC (ps)
     - hold WC (ps)
     - hold BC (ps)
     - DRC
     - verdict
   * - ``crn_arq_combine``
     - 10,785
     - 1,446
     - 45.7 %
     - +361.0
     - 0
     - +583.9
     - 0
     - +39.2
     - +8.7
     - 0
     - PASS, re-timed
   * - ``crn_rob``
     - 11,668
     - 4,215
     - 42.6 %
     - +163.8
     - 0
     - +485.3
     - 0
     - +51.5
     - -4.9
     - 0
     - FAIL, hold BC, re-timed

Both blocks have no unrouted net. Area is that of the standard cells and
macros, and utilization is that area over the core area. The clock tree of
``crn_arq_combine`` spans 172 to 205 ps at the slow corner and 106 to 130 ps at
the fast one, and that of ``crn_rob`` 206 to 295 ps and 142 to 200 ps.

The other blocks of the default list were not laid out: ``crn_ctrl`` (53,346
cells), ``crn_stats`` (31,938), ``crn_dispatch``, ``crn_unload``,
``crn_code_store``, ``crn_code_table``, ``crn_ingress``, ``crn_enc_in``
(30,424), ``crn_enc_table`` (82,219), ``crn_enc_out``, and the encoder and
decoder cores at 32 lanes. Blocks over about 30,000 cells need the machine's
memory to themselves, and the machine was shared with the full-design
synthesis and other builds.

The 32-lane decoder core (53,216 cells after synthesis) stopped in detailed
routing at the 4-hour limit in an earlier run whose reports were not kept, and
it was not laid out again, so the cause is not established from the flow's
reports. Its floorplan holds 23 RAM macros for about 53,000 cells: four 128x64
register files for the accumulators, eight 256x34 RAMs for the messages, five
64x64 register files for the layer buffer and six 128x64 RAMs for the three
channel buffers, each buffer's 65-bit word taking two macros of which the
second holds one bit. The wide buses into these macros (260 message bits,
288 layer buffer bits and 195 accumulator bits a cycle) meet at their pin
edges. These are the first things to check in the global routing congestion
report of the next run.

Gate-level results
------------------

``make gls`` (``GLS_LANES=32``, ``GLS_CASE=z16_clean``, 1 iteration at Z = 16)
ran on the netlists of ``crn_ctrl`` (53,346 cells) and of the decoder core at
32 lanes (53,216 cells): 7 passed, 2 failed.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``ctrl_known_in_reset``, ``ctrl_known_after_reset``
     - pass
   * - ``ctrl_reset_values``, ``ctrl_ring_enable``, ``ctrl_descriptor_fetch``
     - pass
   * - ``core_known_in_reset``, ``core_known_after_reset``
     - pass
   * - ``core_decode``
     - fail: no end of decode within 20,000 cycles, and every control output
       of the core is unknown after the decode starts
   * - ``core_unload``
     - fail, as a consequence

So both netlists leave reset with every control output known. The core's
control outputs become unknown once it decodes. The cause was not found. The
macro models return unknown words for addresses never written, and the RTL
masks such words (accumulator words of fresh columns, message words of the
first iteration) with flags, so an unknown that passes such a mask in the
synthesized logic is the first thing to check. The RTL simulations start the
RAM models from random contents and never see it.

Builds
------

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - area (um2)
     - target
   * - ``default``
     - 2,215,202
     - 509,207
     - ``make synth``
   * - ``no_encoder``, ``no_arq``, ``no_stats``
     - not measured
     - not measured
     - ``make synth``, still in synthesis of the first of them when these
       figures were written

Open items
----------

- ``make synth`` fails on the 8 reset data paths of the dispatcher's buffer
  table (see Full design). Every other endpoint of the full design has
  +67.2 ps or more at the slow corner.
- ``make pnr`` passed for ``crn_arq_combine`` only, after re-timing with the
  present port clock constraint. ``crn_rob`` fails hold at the fast corner by
  4.9 ps, and every other block was not laid out or did not finish.
- ``make gls`` fails the core's decode with unknown control outputs.
- The port clock latency is a single value per block. A block whose tree
  spreads more than the input and output paths can absorb at both corners
  needs hold buffers on its ports.
- The timing models are written at the slow corner only, so the full design
  is timed at the slow corner only.
