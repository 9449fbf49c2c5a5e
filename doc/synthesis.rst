Synthesis
=========

The engine is synthesized on the ASAP7 slow corner (RVT cells, SS libraries)
against ``syn/bsr.sdc``, which sets one clock ``clk`` of 2,083 ps (480 MHz)
with 50 ps of uncertainty. Every data input has a maximum delay of 600 ps and
a minimum of 50 ps, and every output a maximum of 600 ps and a minimum of 0.
The reset input ``rst`` is timed like the other inputs. In ``bsr_top`` it
drives the 15 registered reset copies, the receive input stage and the gates
that hold the port handshakes low in the first cycle of reset. RAMs of more than 4,096 bits
are built by ``bsr_ram_sp`` and ``bsr_ram_1r1w`` from fakeram7 and
fakeregfile macros, whose Liberty models are read after the standard cells. Smaller arrays are built from flops. Registers
keep their polarity so that an equivalence check can pair them with the RTL.
The tool, its version and its scripts are described in ``tools/README.rst``.

Running synthesis
-----------------

``make synth`` synthesizes ``bsr_top`` for the 200G and 400G builds and writes
each result to ``build/synth/<build>/bsr_top``. It fails when the estimate of
either build misses the clock, after both builds have run.

To synthesize units as their own tops, name them to ``make synth-units``:

.. code-block:: sh

   make synth-units BUILD=200g UNITS="bsr_csr bsr_dma bsr_cq"

Two units are synthesized at a time with two threads each (``--jobs`` and
``--threads`` change this). The script reports each start and finish, then
prints one line per unit, the RAM macros of each RAM instance, the flop arrays
over 4,096 bits and the worst paths. ``--summary-only`` reads the reports of
an earlier run again. The script fails when a run fails, when a report is
missing or cannot be parsed, or when a netlist contains a latch or a cell that
is not in the libraries.

.. list-table:: Settings
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Effect
   * - ``SYNTH_THREADS``
     - Threads of one run (2 by default)
   * - ``SYNTH_MEMORY_MAX_BITS``
     - Largest array built from flops (4,096 by default). A larger array
       stops the run.
   * - ``SDC``
     - Constraints (``syn/bsr.sdc`` by default)
   * - ``FLOW_HOME``
     - OpenROAD flow scripts, which hold the ASAP7 libraries

.. list-table:: Files in each unit folder
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``<top>.v``
     - Gate netlist
   * - ``synth.log``
     - Messages of the run
   * - ``reports/results.rpt``, ``reports/cells.rpt``
     - Cell count, area and cell usage
   * - ``reports/memories.rpt``
     - Arrays built from flops
   * - ``reports/estimate.rpt``
     - Latest paths, timed with estimated wires, clock tree and port buffers
   * - ``reports/paths.rpt``, ``reports/endpoints.rpt``
     - Paths of the netlist as written, with ideal clocks

Current result
--------------

On commit ``0d36c9b``, after the dual-port arrays of 128 words moved to two
64-word macros, ``make synth BUILDS=200g`` meets 2,083 ps with 27 ps
(1,485,303 cells, 330,203 registers, 1,206,510 um\ :sup:`2`, 3,305 RAM
macros: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32, 910
fakeregfile_32x46 and 2,259 fakeregfile_64x64), on the path from
``u_req_comp.u_pipe.s2_slice_reg`` to ``s3_walk_rec_reg`` in the execute
stage of ``bsr_req_comp``. It ran for 1,046 s beside a CI run. An earlier
run on ``381ea6b``, whose RTL of ``bsr_cq``, ``bsr_mpt`` and ``bsr_resp_rd``
was later taken back, met with 58 ps. ``make synth BUILDS=400g`` on
``0d36c9b`` meets 2,083 ps with 5 ps (1,593,382 cells, 359,003 registers,
1,333,440 um\ :sup:`2`), on the path from
``u_resp_rx.u_pipe.srq_wr_hit_reg`` to the write data of the context RAM of
``bsr_resp_rx``, in 704 s. Margins of this size are within the error of the
estimate. ``make netlist-sim`` and ``make equiv-unit`` were not run on these
netlists. The runs below are of earlier RTL,
with fakeregfile_128x64 macros.

Both builds of the RTL of commit ``e1a8c6d`` were synthesized whole with
``rst`` timed, at the same time, with ``make synth BUILDS=200g`` and ``make
synth BUILDS=400g`` on a machine shared with other runs. The 200G build meets
2,083 ps with 19 ps, on the segmenter of ``bsr_req_tx`` (the byte offset to
the low half of the payload address), and the 400G build with 12 ps, on the
kill of a session's WQE read tags in ``bsr_req_tx`` (the item pipeline's slot
to the dead flags of the fetch tags). The slack is the estimate with wires,
clock tree and port buffers. Area is in um\ :sup:`2` and includes the macros.
CPU time and peak memory were not measured in these runs.

.. list-table:: Whole top, RTL of commit ``e1a8c6d``
   :header-rows: 1
   :widths: 7 10 9 10 26 7 16 7 8

   * - Build
     - Cells
     - Registers
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path
     - CPU time (s)
     - Peak memory (GB)
   * - 200G
     - 1,419,672
     - 328,332
     - 984,328
     - 1,598: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,305 fakeregfile_128x64, 106 fakeregfile_32x46, 51 fakeregfile_64x64
     - 19
     - ``u_req_tx.u_sess.u_seg.s3_offset_next_reg[1]`` to
       ``s4_raddr_low_reg[31]``
     - not measured
     - not measured
   * - 400G
     - 1,515,504
     - 356,668
     - 1,068,524
     - 1,883: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,533 fakeregfile_128x64, 155 fakeregfile_32x46, 59 fakeregfile_64x64
     - 12
     - ``u_req_tx.u_items.x_slot_reg[7]`` to ``u_req_tx.u_fetch.dead_reg[2]``
     - not measured
     - not measured

Every path meets the clock. The paths from the reset copies that the estimate
lists have at least 189 ps at 200G (to the AXI4-Lite and AXI4 handshakes) and
109 ps at 400G. The execute stage of ``bsr_req_comp``, which set the worst
path of both builds before, now compares sequence numbers without
subtractors and takes its forwarded slice from a register, and it is no
longer among the latest paths. On commit ``9528414``, before that change,
the same runs missed by 103 ps at 200G and 141 ps at 400G on that stage.

The eight ``fakeregfile_128x64`` macros more than on ``818d38e`` hold the mark
bits of failed context writebacks in ``bsr_qpc``. On ``818d38e`` the same
runs gave 2 ps at 200G and 41 ps at 400G, and its parent ``7662400`` missed
by 20 ps at 400G on the receive pipeline of ``bsr_resp_rx``, a path whose RTL
neither commit changed. Such swings of a few tens of picoseconds between
small changes are within the error of an estimate before layout.

Before, the RTL of commit ``cc1d40a`` was synthesized whole again
once ``rst`` was timed with its input delay, one build after the other, with
``make synth BUILDS=200g`` and ``make synth BUILDS=400g`` under
``/usr/bin/time -v`` on a lightly loaded machine. The 200G build missed
2,083 ps by 1.2 ps on a path of the cache lanes of ``bsr_qpc``, and the 400G
build met it with 22.7 ps on the execute stage of ``bsr_req_comp``.

.. list-table:: Whole top, RTL of commit ``cc1d40a``, ``rst`` timed
   :header-rows: 1
   :widths: 7 10 9 10 26 7 16 7 8

   * - Build
     - Cells
     - Registers
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
     - Run time (s)
     - Peak memory (GB)
   * - 200G
     - 1,380,367
     - 321,626
     - 974,830
     - 1,582: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,289 fakeregfile_128x64, 106 fakeregfile_32x46, 51 fakeregfile_64x64
     - −1.2
     - ``u_qpc.u_lanes.u_local.replay_reg[3]`` to
       ``u_qpc.u_lanes.u_park.link_reg[97][5]`` (57)
     - 317
     - 4.7
   * - 400G
     - 1,490,858
     - 349,963
     - 1,060,380
     - 1,867: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,517 fakeregfile_128x64, 155 fakeregfile_32x46, 59 fakeregfile_64x64
     - 22.7
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg[2]`` (51)
     - 287
     - 4.8

No path from ``rst`` is among the failing ones. The latest of them goes
through the transmit valid gate to ``m_axis_tx_tvalid``, with 332.5 ps of
slack at 200G and 307.7 ps at 400G, and the receive ready output has 430.6 ps
and 420.2 ps. The estimate names only the latest path from any input to a
register, which is not from ``rst`` (184.6 ps at 200G from
``m_axis_tx_tready``, 557.9 ps at 400G from ``m_axi_wready``), so every path
from ``rst`` to a register, the reset copies and the receive input stage
among them, has at least that much. At 200G the execute-stage path of
``bsr_req_comp`` that missed by 6.8 ps with ``rst`` untimed is no longer
among the four latest paths, which all run into the park links of the cache
lanes and are within 1.3 ps of the clock. A difference of a few picoseconds
between two runs is within the error of an estimate before layout.

Before, with a false path on ``rst``, the RTL of commit ``cc1d40a`` was
synthesized whole with the same commands. The 200G build missed 2,083 ps by
6.8 ps, on the same execute-stage path of ``bsr_req_comp`` as the commit
below, and the 400G build met it with 44 ps. The machine was shared with a
CI run (load average about 40), so no run time is given.

.. list-table:: Whole top, RTL of commit ``cc1d40a``, ``rst`` untimed
   :header-rows: 1
   :widths: 8 12 11 12 29 8 20

   * - Build
     - Cells
     - Registers
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - 1,381,319
     - 321,626
     - 974,918
     - 1,582: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,289 fakeregfile_128x64, 106 fakeregfile_32x46, 51 fakeregfile_64x64
     - −6.8
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg[7]`` (48)
   * - 400G
     - 1,484,536
     - 349,963
     - 1,059,888
     - 1,867: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,517 fakeregfile_128x64, 155 fakeregfile_32x46, 59 fakeregfile_64x64
     - 44
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg[11]`` (49)

The 200G miss is not repaired. ``make synth`` reports it but does not fail
on it. The netlist simulation and the unit equivalence checks below were run
on commit ``fcb07a9`` only.

Both builds of commit ``fcb07a9`` were synthesized whole, one build at a
time, with the shipped limit of 4,096 flop bits per array and two threads.
Each make call ran under ``/usr/bin/time -v``, which gave the wall time and
the peak resident memory:

.. code-block:: sh

   SYNTH_THREADS=2 make synth BUILDS=200g
   SYNTH_THREADS=2 make synth BUILDS=400g

Both builds meet 2,083 ps at the slow corner with estimated wires, clock
tree and port buffers. Area is in um\ :sup:`2` and includes the macros. The
8-core machine was shared with other jobs (load average 30 to 50).

.. list-table:: Whole top, RTL of commit ``fcb07a9``
   :header-rows: 1
   :widths: 7 10 9 10 26 7 16 7 8

   * - Build
     - Cells
     - Registers
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
     - Run time (s)
     - Peak memory (GB)
   * - 200G
     - 1,365,680
     - 319,419
     - 953,345
     - 1,510: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,217 fakeregfile_128x64, 106 fakeregfile_32x46, 51 fakeregfile_64x64
     - 2.4
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg[6]`` (50)
     - 631
     - 4.7
   * - 400G
     - 1,466,227
     - 347,756
     - 1,037,672
     - 1,795: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,445 fakeregfile_128x64, 155 fakeregfile_32x46, 59 fakeregfile_64x64
     - 4.4
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg[11]`` (46)
     - 896
     - 4.8

As on ``fe13cd2``, the worst path of both builds is the execute stage of
``bsr_req_comp``, from the bypass select through the hold decision of the
new slice to the walk record. Its slack fell from 6.0 ps to 2.4 ps at 200G
and from 19.0 ps to 4.4 ps at 400G, which is within the error of an estimate
before layout. At 200G the read row of the record RAM
(``u_req_comp.u_pipe.u_rec_ram``) has 6.8 ps to the same register. Every
path that ends elsewhere has at least 140 ps. These are the reset copies
of ``bsr_top`` (``rst_unit_reg``) to the AXI4 valid and ready outputs
(155.9 ps at 200G, 142.5 ps at 400G), ``m_axi_wready`` to the write data
FIFO of ``bsr_dma`` (335.7 ps at 200G) and ``m_axis_tx_tready`` to the
output skid of ``bsr_tx_encap`` (450.7 ps at 400G). No clock was relaxed,
and no netlist holds a latch or a cell that the libraries lack
(``tools/synth_units.py --summary-only``).

The only warning of both runs is the read of ``mem_reg`` in
``rtl/lib/bsr_fifo.v``, which can pass the end of a 10-entry array. Both
pointers wrap at the last entry, so they never pass it, and
``bsr_fifo_ptr_checker`` asserts that in every simulation.

Netlist simulation
------------------

``make netlist-sim`` runs each netlist of ``make synth`` in place of the RTL,
with the ASAP7 RVT cell models of the platform (``verilog/stdcell``) without
their timing and the RAM macro models of ``dv/models``. Every flop of the
netlist starts unknown. Two benches run on each netlist:

* The top-level row named by ``NETLIST_ROW`` (``top_req_b2b_two_acks`` by
  default, with the build appended). The engine sends four WQEs in five
  packets across the PSN wrap, and the scripted peer answers with two pairs
  of ACKs, each pair back to back. The completions, the pcap and the port
  checks are checked as in the RTL row.
* ``tb_top_xreset``, which holds ``rst`` for 20 cycles with idle inputs and
  every ready input asserted, then checks that none of the 12 valid and ready
  outputs of ``bsr_top`` is X or Z in the last reset cycle and in each of the
  2,000 cycles after it (``NETLIST_RESET_CYCLES``).

The netlist is flat, so the checkers that bind to units are left out. The
checkers that the top-level benches bind to the ports of ``bsr_top`` (AXI4,
AXI4-Lite, CQE order, reset ports, atomic writes and ORD) run.

.. list-table:: Netlists of commit ``e1a8c6d``, ``make netlist-sim``
   :header-rows: 1
   :widths: 12 44 44

   * - Build
     - ``top_req_b2b_two_acks``
     - Reset from X
   * - 200G
     - pass, 345 s
     - pass, 118 s
   * - 400G
     - pass, 479 s
     - pass, 118 s

Each netlist was run with ``make netlist-sim BUILDS=200g`` or
``BUILDS=400g`` after its ``make synth`` run of the section Current result,
the two builds at the same time.
The row takes 12,979 cycles on the 200G netlist and 12,968 on the 400G
netlist, as on commit ``fcb07a9``. The runs of ``tb_top_xreset`` on the RTL and without reset, which
are described with the netlists of ``fe13cd2``, were not repeated.

Equivalence of the units
------------------------

``make equiv-unit`` synthesizes every unit that ``bsr_top`` instantiates as
its own top, with the parameters of its instance, and proves its netlist
equal to its RTL with the equivalence checker. Each module is checked once
per parameter set, so the two arbiters (``u_mchk_arb`` and ``u_chk_arb``) share
one check. A unit passes only on a proof. A check that fails or ends without
an answer within ``EQUIV_WALL`` seconds fails the run. The run below used
this command on commit ``392ef61``, whose RTL is that of ``fcb07a9``:

.. code-block:: sh

   SYNTH_THREADS=2 make equiv-unit BUILD=200g EQUIV_CHECKS=2 EQUIV_WALL=1200

Units are synthesized one at a time, and up to two checks run behind them,
so a check can wait in the queue before it starts. The times in the table
are those of the synthesis and of the check alone. The machine was shared
with other jobs (load average 40 to 57), and each check ran at about a fifth
of one core. The 400G build was not checked.

.. list-table:: Units of ``bsr_top``, 200G build
   :header-rows: 1
   :widths: 16 18 12 11 11 32

   * - Unit
     - Instances
     - Verdict
     - Synthesis (s)
     - Check (s)
     - Note
   * - ``bsr_csr``
     - ``u_csr``
     - pass
     - 19
     - 169
     -
   * - ``bsr_cmd_merge``
     - ``u_cmd_merge``
     - pass
     - 4
     - 10
     -
   * - ``bsr_dma``
     - ``u_dma``
     - pass
     - 79
     - 318
     -
   * - ``bsr_rx_parse``
     - ``u_rx_parse``
     - pass
     - 98
     - 326
     -
   * - ``bsr_qpc``
     - ``u_qpc``
     - undecided
     - 443
     - 14
     - A RAM macro of the reference has no partner in the netlist
   * - ``bsr_sched``
     - ``u_sched``
     - pass
     - 24
     - 331
     -
   * - ``bsr_req_tx``
     - ``u_req_tx``
     - undecided
     - 155
     - 1,202
     - No answer within 1,200 s
   * - ``bsr_mpt``
     - ``u_mpt``
     - undecided
     - 223
     - 1,203
     - No answer within 1,200 s
   * - ``bsr_tx_encap``
     - ``u_tx_encap``
     - pass
     - 82
     - 354
     -
   * - ``bsr_resp_rx``
     - ``u_resp_rx``
     - pass
     - 350
     - 1,121
     -
   * - ``bsr_resp_rd``
     - ``u_resp_rd``
     - pass
     - 345
     - 498
     -
   * - ``bsr_arb_rr``
     - ``u_mchk_arb``, ``u_chk_arb``
     - pass
     - 3
     - 7
     -
   * - ``bsr_req_comp``
     - ``u_req_comp``
     - undecided
     - 138
     - 923
     - No relation found between the registers of the two sides
   * - ``bsr_cq``
     - ``u_cq``
     - pass
     - 206
     - 165
     -
   * - ``bsr_cc``
     - ``u_cc``
     - pass
     - 33
     - 24
     -
   * - ``bsr_timer_code``
     - ``u_timer_code``
     - pass
     - 4
     - 2
     -
   * - ``bsr_timer``
     - ``u_timer``
     - pass
     - 335
     - 283
     -

Every undecided check fails the run, and each one is listed in the known
issues. ``bsr_qpc`` stopped after 14 s without an answer, because a RAM
macro of the reference has no partner in the netlist. Each park bank of the
cache lanes (``u_lanes.u_park.u_bank_net`` and ``u_bank_local``) stores
items of 456 bits in eight macro columns of 64 bits. The eighth column holds
only bits 448 to 455, which are bits 2 to 9 of the slot field. The park
stores the items of the lookup stage, which never set the slot field, so
synthesis removed that column of both banks (22 macros of 128x64 bits in
the netlist against 24 in the reference). Storing the park words without
the slot field would fit each bank in seven macros on both sides. The
checks of ``bsr_req_tx`` and ``bsr_mpt`` used the whole wall budget of
1,200 s without an answer. An earlier check of ``bsr_mpt`` on older RTL
passed in about 7.5 minutes (Tools, section Scripts). ``bsr_req_comp``
stopped after 923 s, because the checker found no relation between the
registers of the two sides, with 2,411 registers left without
a partner. The job names no reset, and the checker suggests naming one, so
that the netlist cannot start in a state that the RTL lacks. That was not
tried.

The whole run took 3,842 s of wall time, with a peak of 3.3 GB in one
process (``/usr/bin/time -v``). 13 of the 17 checks pass.

The units whose RTL changed since then for the resend and fence-queue mends
were checked again on the RTL of ``e1a8c6d`` with ``make equiv-unit
UNIT="bsr_resp_rd bsr_req_tx"`` and ``make equiv-unit UNIT=bsr_req_comp``,
200G build, with the default budget of 1,800 s, on a machine shared with
other runs. ``bsr_req_tx`` passed (synthesis 31 s, check 111 s),
``bsr_resp_rd`` passed (33 s, 189 s), and ``bsr_req_comp`` was undecided
again (92 s, check stopped after 1,242 s: no relation found between the
registers of the two sides, with 2,225 registers left without a partner).

Whole top on commit ``fe13cd2``
-------------------------------

Both builds of commit ``fe13cd2`` were synthesized whole with ``make synth``,
one build at a time, with the shipped limit of 4,096 flop bits per array and
two threads:

.. code-block:: sh

   make synth BUILDS=200g
   make synth BUILDS=400g

Both builds meet 2,083 ps at the slow corner with estimated wires, clock
tree and port buffers. Area is in um\ :sup:`2` and includes the macros. Run
time is the wall time of the make call on an 8-core machine shared with other
jobs (load average 25 to 60).

.. list-table:: Whole top, RTL of commit ``fe13cd2``
   :header-rows: 1
   :widths: 8 11 10 11 28 8 16 8

   * - Build
     - Cells
     - Registers
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
     - Run time (s)
   * - 200G
     - 1,356,757
     - 317,440
     - 950,756
     - 1,505: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,213 fakeregfile_128x64, 105 fakeregfile_32x46, 51 fakeregfile_64x64
     - 6.0
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg`` (50)
     - 465
   * - 400G
     - 1,455,159
     - 345,701
     - 1,034,489
     - 1,788: 58 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,439 fakeregfile_128x64, 154 fakeregfile_32x46, 59 fakeregfile_64x64
     - 19.0
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_walk_rec_reg`` (53)
     - 1,017

In both builds the worst path is the execute stage of ``bsr_req_comp``, from
the bypass select through the hold decision of the new slice. At 200G the
same start has 6.9 ps to ``s3_slice_reg`` (51 cells). Every other path
reported has at least 120 ps: the reset copies of ``bsr_top``
(``rst_unit_reg``) to the AXI4-Lite handshakes (198 ps at 200G) and to the
AXI4 valid outputs (120.7 ps at 400G), and ``m_axis_tx_tready`` to the output
skid of ``bsr_tx_encap`` (267.6 ps at 200G). No clock was relaxed, and no
netlist holds a latch or a cell that the libraries lack
(``tools/synth_units.py --summary-only``).

Before ``fe13cd2`` the run stopped on the flop array of the output queue of
``bsr_req_comp`` (``u_req_comp.u_queues.u_out.u_queue.mem_reg``), which held
10 events of 580 bits (5,800 bits) after the event depth was raised to 11.
The queue is now two FIFOs of half the word that move in step, 2,900 bits
each.

Synthesis warned that the read of ``mem_reg`` in
``rtl/lib/bsr_fifo.v`` can pass the end of a 10-entry array. Both pointers
wrap at the last entry, so they never pass it, and ``bsr_fifo_ptr_checker``
asserts that in every simulation. It also warned that the function
``slice_hold`` of ``bsr_req_comp_exec`` read ``rec_ssn`` and ``rec_last``
outside its arguments, which a simulator does not follow in a continuous
assignment. They are passed as arguments since the runs above, which
leaves the netlist unchanged, because synthesis already followed them.

The netlists of ``fe13cd2`` passed ``make netlist-sim`` as below.

.. list-table:: Netlists of commit ``fe13cd2``, ``make netlist-sim``
   :header-rows: 1
   :widths: 12 44 44

   * - Build
     - ``top_req_b2b_two_acks``
     - Reset from X
   * - 200G
     - pass, 912 s
     - pass, 349 s
   * - 400G
     - pass, 648 s
     - pass, 120 s

The row took 12,979 cycles on the 200G RTL and 12,968 on the 400G netlist.
The times are wall times on the shared machine, where the 200G netlist ran at
about 25 % of one core. A first run of the 400G row was killed at
cycle 9,789 while the shared machine had no free memory, and the run in
the table was started again from the beginning. ``tb_top_xreset`` also
passed on the 200G RTL, and it failed when ``rst`` was never asserted,
because every control output was then X.

Layout
------

Every unit that ``bsr_top`` instantiates is listed in ``syn/pnr_units.txt``
and laid out alone by ``make pnr``, at full size and with the parameters of
its instance. The unit is synthesized as its own top, then placed, given a
clock tree and routed by the stock ASAP7 flow of the OpenROAD flow scripts,
with the settings of ``syn/config.mk`` and the constraints of
``syn/bsr.sdc``. Timing is reported at the slow (WC) and fast (BC) corners.
The routed netlist is then proved equal to the RTL of the same synthesis run
by the equivalence checker. The logic of ``bsr_top`` itself, which is the
reset register of each unit and the wiring between the units, is not laid
out. Layout is outside CI.

``make pnr`` lays out ``PNR_JOBS`` units at once, each on ``PNR_CORES``
cores (2 by default, with as many jobs as the machine has pairs of cores).
You can lay out one unit, or a few, with these commands:

.. code-block:: sh

   make pnr PNR_UNITS=bsr_cc
   make pnr PNR_UNITS="bsr_cmd_merge bsr_timer_code" PNR_JOBS=2
   make pnr-report PNR_UNITS=bsr_cc

A unit takes up to 6 GB of memory and, while it runs, up to 10 GB of disk.
The databases of the stages before routing are deleted when its layout
ends, which leaves 1 to 3 GB per unit with the GDS. Each unit folder under
``build/pnr/200g`` holds the flow's logs and reports, the check and
``run.txt``, which records the exit status and run time of each step.
``make pnr-report`` prints the figures of an earlier run again. The report
fails for a unit whose report, figure or verdict is missing, for a unit with
an open net, a router violation, negative setup or hold slack at either
corner, or an equivalence check that did not pass, and when the list leaves
out a unit that ``bsr_top`` instantiates.

RAM macros
~~~~~~~~~~

Dual-port arrays are built from the ``fakeregfile_64x64`` and
``fakeregfile_32x46`` models only. The ``fakeregfile_128x64`` model places
its M4 power straps 0.048 um from the edge that holds its pins, 0.024 um
from the end of each pin, which is inside the corner and end-of-line spacing
of M4. Every layout that held one ended routing with violations at its pin
edge (529 in ``bsr_timer_deliver``, 2,212 in ``bsr_cc`` and 22,313 in
``bsr_sched`` on commit ``cb97c6b``), and no setting cleared them. The other
two models keep their straps 0.096 um in, and every unit now routes with no
violation. A 128-word array takes two 64-word macros and a read row select,
which costs about 1.7 times the macro area of those arrays.

Constraints and settings
~~~~~~~~~~~~~~~~~~~~~~~~

The clock is 2,083 ps (480 MHz) with 50 ps of uncertainty, which applies to
setup and to hold. Every data input has a maximum delay of 600 ps and a
minimum of 50 ps, and every output a maximum of 600 ps and a minimum of
0 ps. A unit without a clock input is timed against a virtual clock of the
same period. The reset is timed like any other input.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Die
     - 40 % core utilization. ``bsr_cmd_merge``, ``bsr_timer_code`` and
       ``bsr_chk_mux`` get a 30 um square die, because their port buffers
       and pins need more room than their logic.
   * - Placement density
     - 0.60
   * - Macros
     - Placed by the macro placer with a 2 um halo
   * - Clock tree
     - Skew bounded at 50 ps (``tools/README.rst``)
   * - Timing repair
     - The flow's repairs with margins of 20 ps for setup and 25 ps for
       hold, then a second hold repair after clock tree synthesis with up to
       60 % of the instances in buffers (``syn/pnr_hold.tcl``)
   * - Router
     - The flow's default passes

The clock tree of a unit with macros has 300 to 740 ps of latency. The ports
are timed against the ideal clock, so every path from an input to a
register needs about that much delay for hold, and the repair pads it. When
the padding lands on a net that also starts a long path, such as ``rst`` or
a wide input bus, the long path then misses setup. Without the skew bound
the tree builder spent up to 370 ps of skew on setup, 15,000 to 110,000
hold buffers followed, and the WC setup of ``bsr_req_comp`` fell to
-460 ps. The margins cover the change from the estimated wires of the last
repair to the routed ones, which took up to 20 ps of BC hold.

The units that missed at first were mended in the RTL where a path started
at a port: configuration inputs of the encapsulation unit and the parser,
the firmware read beats of the encapsulation unit, the write numbers of the
completion engine and of the responder read engine, and the context base of
the cache are registered once inside the unit, the reset of ``bsr_cq``,
``bsr_mpt`` and ``bsr_resp_rd`` is registered once more inside the unit, and
ready and event outputs of several units leave from registers.

Results
~~~~~~~

Every unit was synthesized, placed and routed with no router violation and
no open net in the runs below, and every routed netlist that reached the
check was proved equal to its RTL. The table gives the last run of each unit
on its current RTL and settings, with the commit whose RTL of that unit was
laid out (the RTL of the unit is the same in the current commit). Cells are
counted after layout, with the buffers that layout adds. The runs were made
on a shared machine with ``make pnr PNR_UNITS=<unit>``, several at a time.

.. list-table:: Layout results, 200G build, full size
   :header-rows: 1
   :widths: 17 10 9 9 9 9 9 7 21

   * - Unit
     - Commit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Cells
     - Macros
     - Verdict
   * - ``bsr_timer_code``
     - ``1eed88a``
     - 155.6
     - 51.1
     - 504.9
     - 26.6
     - 103
     - 0
     - met
   * - ``bsr_chk_mux``
     - ``1eed88a``
     - 475.9
     - 57.2
     - 661.3
     - 25.4
     - 760
     - 0
     - met
   * - ``bsr_cmd_merge``
     - ``1eed88a``
     - 601.3
     - 57.6
     - 718.8
     - 24.7
     - 201
     - 0
     - met
   * - ``bsr_sched``
     - ``8caf0dd``
     - 13.5
     - 101.5
     - 636.1
     - 16.5
     - 63,053
     - 432
     - met
   * - ``bsr_cc``
     - ``1eed88a``
     - 67.5
     - 82.3
     - 505.1
     - 14.8
     - 54,452
     - 80
     - met
   * - ``bsr_csr``
     - ``1eed88a``
     - 26.2
     - 98.8
     - 537.5
     - 19.8
     - 73,164
     - 0
     - met
   * - ``bsr_rx_parse``
     - ``893d25e``
     - 68.0
     - 108.2
     - 497.1
     - 18.9
     - 120,053
     - 154
     - met
   * - ``bsr_tx_encap``
     - ``088f41a``
     - 21.1
     - 82.9
     - 496.5
     - 13.7
     - 151,416
     - 54
     - met
   * - ``bsr_dma``
     - ``893d25e``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished
   * - ``bsr_req_comp``
     - ``09a12f7``
     - -316.9
     - 77.7
     - 318.3
     - -3.8
     - 214,138
     - 340
     - missed: WC setup, BC hold
   * - ``bsr_cq``
     - ``1eed88a``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished
   * - ``bsr_req_tx``
     - ``61d4be4``
     - -45.6
     - 74.0
     - 574.6
     - 5.0
     - 284,036
     - 326
     - missed: WC setup
   * - ``bsr_mpt``
     - ``893d25e``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished
   * - ``bsr_resp_rx``
     - ``381ea6b``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished
   * - ``bsr_resp_rd``
     - ``893d25e``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished
   * - ``bsr_timer``
     - ``60c4a61``
     - -37.3
     - 82.7
     - 735.8
     - 11.0
     - 359,818
     - 48
     - missed: WC setup
   * - ``bsr_qpc``
     - ``381ea6b``
     - -
     - -
     - -
     - -
     - -
     - -
     - stopped unfinished

Eight units meet every check. The smallest margins are 13.5 ps of WC setup
(``bsr_sched``) and 13.7 ps of BC hold (``bsr_tx_encap``).

Units that miss
~~~~~~~~~~~~~~~

``bsr_req_comp`` misses WC setup by 316.9 ps, from the memory check result
input ``s_mres_iova`` through the placement stage to ``u_place.part_reg``.
Its clock tree has 770 to 810 ps of latency, so each input path is padded
for hold by about that much, and the long input cones lose it from setup.
The BC hold miss of 3.8 ps is into the record RAM. Registering the memory
check results before the placement stage would take the input off the
cone. It was not done.

``bsr_req_tx`` misses WC setup by 45.6 ps, from the payload read tag input
``s_rd_tag`` through hold padding, the tag decode and the descriptor table to
the piece count (``u_pay.pieces_reg``). Its register-to-register paths meet
with 41.8 ps. Registering the read response inputs once before the tag
lookup would mend it and adds a cycle of read latency. It was not done.

``bsr_timer`` misses WC setup by 37.3 ps on its first whole layout with the
current RTL, from the ``tick`` input through the arm issue stage to the new
scan mask register of each bank (``g_bank[*].scan_sup_reg``), a path that the
early arm compare created. Building that mask from the registered entry
valid bits and the appended tail entry would take the input off it. It was
not done. Before, only one bank and the delivery stage were laid out.

The layouts of ``bsr_dma``, ``bsr_mpt``, ``bsr_resp_rd``, ``bsr_cq``,
``bsr_qpc`` and ``bsr_resp_rx`` on their current RTL were started and
stopped unfinished, the last two in clock tree synthesis, so that the CI run
had the machine. Earlier runs of these units give their
likely state. ``bsr_dma`` missed WC setup by 9.0 ps on commit ``6d41227``
from ``rst`` into the request field enables of its read channel, which
commit ``6190ff2`` takes off that path. ``bsr_mpt`` missed WC setup by
17.4 ps on an RTL that was later taken back. ``bsr_qpc`` missed WC setup by
176.2 ps and BC hold by 1.8 ps on commit ``732b987`` without the skew bound,
and its check was undecided because synthesis had removed four macro columns
of the park banks. Those columns are now gone from the RTL, and the context
base, the completed write number and the event outputs are registered.
``bsr_resp_rx`` reached clock tree synthesis with -997 ps of setup before
repair and a tree of about 850 ps latency. ``bsr_resp_rd`` has never
finished a layout.

``bsr_cq`` has not been laid out on these settings. On commit ``67bdc0c``, an
RTL that was later taken back, it missed WC setup by 137.5 ps from the write
number input ``s_wr_done_seq`` to ``level_reg``, and BC hold by 19.1 ps.
The RTL mends of that run (a registered copy of the reset, a hold register
for ``s_qperr_ready`` and registered write numbers), like the registered
reset and port registers of ``bsr_mpt`` and ``bsr_resp_rd``, were taken back
before landing, because the progress checker of the round-robin arbiter
fired under Verilator in ``cq_200g``, ``mpt_200g`` and
``resp_rd_spec_read``, and ``resp_random_400g`` lost a response.

The 400G build has not been laid out.

Whole top on commits ``82c76dc`` to ``71c6d5e``
-----------------------------------------------

These runs cover the single-port RAMs of ``bsr_req_comp``, ``bsr_cq``
and the configuration copies, the SRQ limit event, the placement hold of the
requester and, in the 400G run, the timing fixes of the responder's context
update and atomic unit. Each build was synthesized whole with one of these
commands from a checkout of the commit in the table:

.. code-block:: sh

   export SYNTH_MEMORY_MAX_BITS=65536
   tools/synth_units.py --jobs 1 rtl/bsr_200g.f build/synth/200g bsr_top
   tools/synth_units.py --jobs 1 rtl/bsr_400g.f build/synth/400g bsr_top

No array is built from flops above 4,096 bits, so ``make synth`` gives the
same netlists with the shipped limit. Each build took about 20 minutes on a
loaded 8-core machine. Area is in um\ :sup:`2` and includes the macros.

.. list-table:: Whole top
   :header-rows: 1
   :widths: 10 9 11 10 34 8 28

   * - Build
     - Commit
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - ``71c6d5e``
     - 1,300,182
     - 800,256
     - 1,187: 40 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       909 fakeregfile_128x64, 105 fakeregfile_32x46, 55 fakeregfile_64x64
     - −34.4
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_slice_reg[214]`` (46)
   * - 400G
     - ``48703e7``
     - 1,397,135
     - 887,725
     - 1,486: 40 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,151 fakeregfile_128x64, 154 fakeregfile_32x46, 63 fakeregfile_64x64
     - 36
     - ``u_req_tx.u_items.x_slot_reg`` to ``u_pay.u_prefetch.desc_pending_reg``
       (47)
   * - 200G
     - ``ff2dc30``
     - 1,303,088
     - 805,027
     - 1,247: 36 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       973 fakeregfile_128x64, 105 fakeregfile_32x46, 55 fakeregfile_64x64
     - 28
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_credit_post_reg`` (48)
   * - 400G
     - ``ff2dc30``
     - 1,405,181
     - 892,565
     - 1,546: 36 fakeram7_2048x39, 74 fakeram7_256x256, 4 fakeram7_256x32,
       1,215 fakeregfile_128x64, 154 fakeregfile_32x46, 63 fakeregfile_64x64
     - −5.6
     - ``u_resp_rx.u_pipe.s2_item_reg`` to the ``u_ctx_ram`` write data (37)
   * - 200G
     - ``82c76dc``
     - 1,316,201
     - 784,485
     - 1,661: 64 fakeram7_256x256, 1,437 fakeregfile_128x64,
       105 fakeregfile_32x46, 55 fakeregfile_64x64
     - 18
     - ``u_resp_rx.u_pipe.s2_srqn_reg`` to the ``u_ctx_ram`` write (44)
   * - 400G
     - ``82c76dc``
     - 1,411,150
     - 871,670
     - 1,960: 64 fakeram7_256x256, 1,679 fakeregfile_128x64,
       154 fakeregfile_32x46, 63 fakeregfile_64x64
     - 39
     - ``u_req_comp.u_pipe.s2_bypass_reg`` to ``s3_slice_reg`` (50)

The 200G build of ``71c6d5e`` misses by 34.4 ps on the execute stage of
``bsr_req_comp``, from the bypass select to the rewind-pending bit of the new
slice, which the placement hold of the requester lengthened (the same path
had 28 ps on ``ff2dc30``). Its next path, to ``s3_walk_rec_reg``, has
3.1 ps. The hold is now decided on both candidate slices ahead of the bypass
select. A run of ``bsr_req_comp`` alone, with a report to that endpoint
added outside the repository, moved it from −77.1 ps to +15.8 ps and
``s3_walk_rec_reg`` from −104.6 ps to +2.3 ps (slack before repair, so only
the difference counts), but the whole top was not synthesized again. The 400G build of ``ff2dc30`` missed on two chains of ripple adders,
the context word of the responder's pipe (−5.6 ps) and the read data of
``u_dma.u_rd.out_data_reg`` into ``u_resp_rd.u_serve.u_atomic.dr_orig_reg``
(−4.1 ps). Both had one adder less in the cycle in ``48703e7``, whose
400G build meets with 36 ps. The change to the atomic unit was then taken
out again, because its write request could change while it waited
(``doc/known_issues.rst``), so the final RTL has only the fix of the
responder's context word, and it was not synthesized whole. The worst path that crosses the top is the
reset register to the AXI4-Lite handshakes (over 190 ps). The port-to-port
misses of the unit runs below (``bsr_req_tx``, ``bsr_resp_rd``, ``bsr_cq``)
do not appear in the whole top.

In these runs synthesis warned that the read of ``mem_reg`` in
``rtl/lib/bsr_fifo.v`` can pass the end of a 7-entry array. It also warned that an unknown
``wb_slot_reg`` of ``bsr_slice_port`` can reach a compare in
``bsr_tx_encap``, whose slice port never takes a writeback. Its writeback
state stays idle after reset, so that compare is never used.

Earlier results
---------------

The figures below are for the RTL of commit ``8d09541``. They were measured
with these commands, run from the repository root at that commit:

.. code-block:: sh

   export SYNTH_MEMORY_MAX_BITS=65536
   tools/synth_units.py rtl/bsr_200g.f build/synth/200g \
       bsr_csr bsr_dma bsr_rx_parse bsr_tx_encap bsr_qpc bsr_sched bsr_req_tx \
       bsr_req_comp bsr_resp_rx bsr_resp_rd bsr_mpt bsr_cq
   tools/synth_units.py --jobs 1 rtl/bsr_200g.f build/synth/200g bsr_top
   tools/synth_units.py --jobs 1 rtl/bsr_400g.f build/synth/400g bsr_top

The first runs used a raised limit because five arrays of the RTL then
exceeded 4,096 bits (see below). Those arrays have since moved into RAMs or
been split, and the whole top now synthesizes with the shipped limit. Each unit took
2 s to 68 s with two threads, and each build of ``bsr_top`` about 3 minutes. Slack is the worst setup slack
at 2,083 ps, with wires, clock tree and port buffers estimated for layout.
Depth counts the logic cells of the worst path, without the launching flop
and the buffers that layout will add. Area is in um\ :sup:`2` and includes
the macros.

.. list-table:: Synthesis results, 200G build unless stated
   :header-rows: 1
   :widths: 13 9 9 24 7 38

   * - Unit
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - ``bsr_csr``
     - 43,632
     - 6,357
     - none
     - 64
     - ``rst`` to ``s_axil_rvalid`` (1)
   * - ``bsr_dma``
     - 71,413
     - 10,433
     - none
     - 15
     - ``s_wr_req_valid`` to ``u_wr.u_job_fifo.mem_reg`` (28)
   * - ``bsr_rx_parse``
     - 44,573
     - 26,658
     - 68 fakeregfile_128x64, 10 fakeregfile_32x46
     - 59
     - ``u_res_q.rd_ptr_reg`` to ``stat_rx_fw`` (18)
   * - ``bsr_tx_encap``
     - 57,813
     - 29,634
     - 56 fakeregfile_128x64, 38 fakeregfile_32x46, 8 fakeregfile_64x64
     - 67
     - ``cfg_fwtx_log`` to ``m_fw_rd_req_addr`` (14)
   * - ``bsr_qpc``
     - 238,778
     - 40,381
     - 22 fakeregfile_128x64
     - 47
     - ``u_wait.open_qpn_reg`` to ``stat_evict`` (15)
   * - ``bsr_sched``
     - 9,672
     - 150,796
     - 544 fakeregfile_128x64 (184 after the ready FIFO was packed four
       entries to a word and the calendar added, ``make synth-units
       UNITS=bsr_sched``)
     - 49
     - ``e1_qpn_reg`` to ``u_ready_fifo.count_reg`` (33)
   * - ``bsr_req_tx``
     - 99,888
     - 56,231
     - 142 fakeregfile_128x64, 24 fakeregfile_32x46
     - 4
     - ``u_sess.s2_tx_reg`` to ``u_sess.s3_rem_reg`` (32)
   * - ``bsr_req_comp``
     - 25,407
     - 135,715
     - 480 fakeregfile_128x64
     - 8
     - ``w1_slot_reg`` to ``u_slice_ram`` write data (45)
   * - ``bsr_resp_rx``
     - 92,989
     - 57,721
     - 152 fakeregfile_128x64, 30 fakeregfile_32x46
     - 60
     - ``u_place.u_post_queue.rd_ptr_reg`` to ``m_wnote_valid`` (14)
   * - ``bsr_resp_rd``
     - 16,077
     - 11,077
     - 32 fakeregfile_128x64
     - 131
     - ``s2_slice_reg`` to ``stat_nak_err`` (18)
   * - ``bsr_mpt``
     - 142,277
     - 115,784
     - 256 fakeram7_128x64, 32 fakeregfile_64x64
     - 92
     - ``u_check.s2_off_lo_reg`` to ``u_check.s3_end_carry_reg`` (34)
   * - ``bsr_cq``
     - 85,822
     - 38,915
     - 96 fakeregfile_128x64
     - 13
     - ``s_wr_done_seq`` to ``u_ring.known_reg`` (33)
   * - ``bsr_top``
     - 867,909
     - 670,999
     - 1,984: 256 fakeram7_128x64, 1,592 fakeregfile_128x64,
       96 fakeregfile_32x46, 40 fakeregfile_64x64
     - −146
     - ``u_req_comp.s2_slot_reg`` to ``u_req_comp.u_slice_ram`` write
       data (54)
   * - ``bsr_top`` 400G
     - 952,672
     - 722,345
     - 2,148: 256 fakeram7_128x64, 1,712 fakeregfile_128x64,
       132 fakeregfile_32x46, 48 fakeregfile_64x64
     - −93
     - ``u_mpt.g_port[0].u_port.u_check.s2_off_lo_reg`` to
       ``s3_iova_lo_reg`` (32)

No netlist contains a latch, a black box or a cell that the libraries lack.
The tool trades spare time for area, so a unit that meets the clock shows a
slack of tens of picoseconds whatever its real margin. Built for speed,
``bsr_csr``, ``bsr_dma``, ``bsr_sched``, ``bsr_resp_rd`` and ``bsr_cq`` would
have 460 ps to 820 ps to spare by the tool's own guess. The other units got no
such note, so their worst paths are close to the clock. The tool relaxes the
whole clock when one path misses it by more than 15 %. That did not happen in
any run: the largest miss was 7.0 % (``bsr_top`` 200G).

Whole top after the execute split
---------------------------------

After the execute stage of ``bsr_req_comp`` was split into execute and post
stages, both builds of the top were synthesized again at full size with the
raised memory limit of the unit runs above:

.. code-block:: sh

   export SYNTH_MEMORY_MAX_BITS=65536
   tools/synth_units.py --jobs 2 rtl/bsr_200g.f build/synth/200g bsr_top
   tools/synth_units.py --jobs 2 rtl/bsr_400g.f build/synth/400g bsr_top

.. list-table:: Whole top, RTL of commit ``c68e875``
   :header-rows: 1
   :widths: 12 10 10 32 8 28

   * - Build
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - 1,296,007
     - 825,912
     - 3,096: 256 fakeram7_128x64, 1,024 fakeram7_64x28,
       1,637 fakeregfile_128x64, 135 fakeregfile_32x46,
       44 fakeregfile_64x64
     - −55
     - ``u_req_tx.u_sess.u_seg.s3_offset_reg`` to ``s4_raddr_reg`` (36)
   * - 400G
     - 1,400,114
     - 953,152
     - 3,535: 256 fakeram7_128x64, 1,024 fakeram7_64x28,
       2,019 fakeregfile_128x64, 184 fakeregfile_32x46,
       52 fakeregfile_64x64
     - 14
     - ``u_dma.u_rd.out_data_reg`` to ``u_resp_rd.u_atomic.dr_orig_reg`` (33)

Before the split, on the RTL of commit ``3772121``, the same commands gave
−170 ps at 200G and −165 ps at 400G, both on the path from
``u_req_comp.s2_bypass_reg`` to the output queue of ``bsr_req_comp`` (54
cells). The 200G miss of commit ``c68e875`` was a 32-bit add of the segment
offset to the remote address, whose carry then selected the upper address
word in the same stage. With the carry select moved one stage later
(``s4_laddr`` and ``s4_raddr`` in ``bsr_req_tx_seg``, commit ``43dcf2a``) the
200G top meets the clock:

.. list-table:: Whole top 200G, RTL of commit ``43dcf2a``
   :header-rows: 1
   :widths: 12 10 10 32 8 28

   * - Build
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - 1,300,851
     - 826,202
     - 3,096, as above
     - 22
     - ``u_req_tx.u_items.u_cfg_ram`` read row to ``u_req_tx.u_sess.quantum_reg``
       (42)

The next paths of that run are ``u_timer.sweep_reg`` to
``u_timer.u_deliver.next_row_reg`` (36 ps, 43 cells) and
``u_resp_rd.u_jobs.valid_reg`` to ``u_resp_rd.s1_qpn_reg`` (53 ps, 41 cells).
The 400G top of commit ``703a238``, which adds the error state fixes and the
split files, meets the clock with 20 ps of slack (1,401,831 cells, area
953,258, the same 3,535 macros), on the path from ``u_dma.u_rd.out_data_reg``
to ``u_resp_rd.u_atomic.dr_orig_reg`` (34 cells). The 200G top of the same
commit meets it with 56 ps (1,296,081 cells, area 826,072, the same 3,096
macros), on the path from ``u_req_comp.s2_bypass_reg`` to
``u_req_comp.s3_walk_rec_reg`` (47 cells). Both figures are estimates before layout, and layout, hold
timing and equivalence checks have not been run.

The macro count of every RAM instance is printed by the
script. ``u_resp_rx.u_pipe.u_rq_window_ram`` (200 macros at 200G) has since
been replaced by the shared receive WQE pool (see the whole-top result with
the pool below), and ``u_resp_rx.u_pipe.u_srq_window_ram`` (104) remains.

The earlier runs below show the state before the fixes.

Both builds of ``bsr_top`` missed 480 MHz in the earlier runs, although every
unit meets it on its own. In ``bsr_top`` the same paths are timed with the wires of a far larger
block, and ``rst``, which arrives 600 ps into the cycle, drives 208,627
registers (233,458 in the 400G build) through one buffer tree.

Three RAM instances hold most of the macros. ``bsr_sched`` uses 512 macros for
``u_ready_fifo`` (65,536 words of 16 bits in macros 64 bits wide, so three
quarters of each macro is unused), ``bsr_req_comp`` uses 320 for ``u_rec_ram``,
and ``bsr_mpt`` uses 256 for its two table copies. The macro count of every RAM
instance is printed by the unit script.

.. list-table:: Flop arrays over 4,096 bits (200G unless stated)
   :header-rows: 1
   :widths: 50 25 25

   * - Array
     - Words x bits
     - Bits
   * - ``bsr_qpc``: ``u_tags.tag_reg``
     - 1,024 x 9
     - 9,216
   * - ``bsr_mpt``: ``u_xlc.line_region_reg`` (each port)
     - 512 x 12
     - 6,144
   * - ``bsr_resp_rx``: ``u_place.u_job_queue.mem_reg``
     - 8 x 676
     - 5,408
   * - ``bsr_dma``: ``u_wdata.u_w_fifo.mem_reg``
     - 8 x 577 (8 x 1,153 in 400G)
     - 4,616 (9,224)
   * - ``bsr_req_comp``: ``u_out.u_queue.mem_reg``
     - 8 x 518
     - 4,144

``bsr_cq`` also holds ``u_ring.cfg_known_reg`` (4,096 x 1 bits) in flops, at
the limit, with a write port for every entry. During the ``bsr_top`` runs the
tool counted it as the source of 47 % of the gates at an early step.

Worst paths
-----------

The table lists the ten worst paths of all runs above, with the bits of one
signal counted once and paths that share a fix merged. Slack and depth are
from the same commands as the results table.

.. list-table::
   :header-rows: 1
   :widths: 8 5 35 52

   * - Slack (ps)
     - Depth
     - Start to end
     - Suggested RTL change
   * - −146
     - 54
     - ``bsr_req_comp``: ``s2_slot_reg`` and ``w1_slot_reg`` to
       ``u_slice_ram`` write data and ``u_out.u_queue.mem_reg``
       (``bsr_top``)
     - Compare ``w1_slot_next`` with ``s1_slot_reg`` one stage early and
       register the result as the ``s2_bypass`` select.
   * - −93
     - 32
     - ``bsr_mpt_check``: ``s2_off_lo_reg`` to ``s3_iova_lo_reg``,
       ``s3_iova_carry_reg`` and ``s3_end_carry_reg`` (``bsr_top`` 400G)
     - Split the 32-bit sums ``iova_lo_2`` and ``end_lo_2`` into 16-bit
       halves with a registered carry, or form them a stage earlier from
       ``off_lo_1``.
   * - −80
     - 29
     - ``rst`` to ``u_dma.u_rd.u_ar_skid.m_data_reg`` and
       ``skid_data_reg`` (``bsr_top``)
     - Register ``rst`` in ``bsr_top`` with one copy per unit, so that the
       port delay and the reset tree are not in series with logic.
   * - −78
     - 6
     - ``rst`` to ``s_axil_wready``, ``s_axil_arready``, ``s_axil_rvalid``
       and ``m_axi_bready`` (``bsr_top``)
     - Drop ``!rst`` from the ready and valid outputs of ``bsr_csr`` and
       ``bsr_dma`` (``s_axil_wready = w_s_ready && !rst``), and let reset
       clear the registers that drive them.
   * - −70
     - 34
     - ``rst`` to ``u_csr.u_stats.count_reg`` (``bsr_top``)
     - Register the counter select decoded from ``w1_addr_reg`` and take
       ``rst`` from the registered copy.
   * - 4
     - 32
     - ``bsr_req_tx``: ``u_sess.s2_tx_reg`` to ``u_sess.s3_rem_reg``,
       ``s3_laddr_low_reg`` and ``s3_raddr_low_reg``
     - Register the even and odd WQE select (``wqe``) and form the length and
       address sums in the next stage.
   * - 13
     - 33
     - ``bsr_cq``: ``s_wr_done_seq`` to ``u_ring.known_reg``
     - Register ``s_wr_done_seq`` at the unit input and hold
       ``cfg_known_reg`` as 64 words of 64 bits, so that the read is not a
       4,096-to-1 multiplexer.
   * - 15
     - 28
     - ``bsr_dma``: ``s_wr_req_valid`` to ``u_wr.u_job_fifo.mem_reg``
     - Put a skid register on the write requests ahead of the arbiter.
   * - 33
     - 33
     - ``bsr_req_tx``: ``u_items.x_slot_reg`` to ``u_items.wb_data_reg``
     - Register the bypassed ``word`` and form the SSN and unacknowledged
       differences one cycle later.
   * - 38
     - 13
     - ``bsr_req_comp``: ``u_out.u_queue.rd_ptr_reg`` to ``m_local_data``
     - Move the 8 x 518 queue to a RAM with a registered read, or register
       ``m_local_data`` behind a skid buffer.

The timing of the netlist as written, with ideal clocks and without the
buffers that layout adds, is negative in 11 of the 12 units (down to
−1,789 ps in ``bsr_req_tx``, ``reports/paths.rpt``). Those paths end in wide
nets, such as write data fanned out to 32 rows of macros, which must be
buffered in layout.

Requester completion pipeline
-----------------------------

The execute stage of ``bsr_req_comp`` is now split into an execute stage and
a post stage, and the unit's outputs leave from registers (see
``doc/design/req_comp.rst``). You can measure the unit alone with these
commands:

.. code-block:: sh

   export SYNTH_MEMORY_MAX_BITS=65536
   make synth-units UNITS=bsr_req_comp BUILD=200g
   make synth-units UNITS=bsr_req_comp BUILD=400g

The rows marked before are the RTL of commit ``3772121``, measured with the
same commands. Spare is the time that the tool estimates a build for speed
would leave on the worst path. A dash means that it gave no estimate because
the path is close to the clock.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 8 8 44

   * - Build
     - RTL
     - Cells
     - Area
     - Slack (ps)
     - Spare (ps)
     - Worst path (depth)
   * - 200G
     - before
     - 46,444
     - 141,364
     - 2
     - −
     - ``s2_bypass_reg`` to ``u_tmr_fifo.count_reg`` (49)
   * - 200G
     - after
     - 51,836
     - 141,978
     - 64
     - 451
     - ``u_place.state_reg`` to ``m_wr_req_ring`` (23)
   * - 400G
     - before
     - 46,530
     - 141,443
     - 21
     - −
     - ``s2_bypass_reg`` to ``u_slice_ram`` write data (41)
   * - 400G
     - after
     - 52,749
     - 142,049
     - 70
     - 423
     - ``s2_bypass_reg`` to ``s3_walk_rec_reg`` (43)

Both builds use 488 fakeregfile_128x64 macros before and after. The worst
path of the execute stage now runs from its merge select, or from the link
RAM output, through the response classification and the retirement decision
into the post stage registers (40 cells at 200G, 68 ps of slack). The slice
RAM write data, the FIFO counts and the event queue are fed from registers.
Before the split, the worst output paths were ``u_place.err_seq_reg`` to
``s_ap_ready`` (22 cells) and ``u_out.u_queue.rd_ptr_reg`` to
``m_local_data`` (11 cells). After it, the deepest output path outside the
placement module is ``s_comp_data`` to ``s_ap_ready`` (7 cells at 200G, 9 at
400G), an input to output path. The host write and memory check outputs of
``bsr_req_comp_place`` are not registered. A register on the host write
request would break the write numbering, which the placement module reads
when its request is taken. The event queue is now 7 x 580 bits, under the 4,096-bit flop
limit, where it was 8 x 580 bits. The run warns that the read of this
seven-entry FIFO can pass its end. Its read pointer wraps at six, so it never
does. The whole top was not synthesized with this RTL.

Requester completion feedback table
-----------------------------------

``make synth-units UNITS=bsr_req_comp BUILD=200g`` on commit ``c3e3211``
(the feedback table of ``bsr_req_comp``) meets 2,083 ps with 45.0 ps of
slack. The same command on an export of commit ``fcb07a9`` gives 40.0 ps.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``fcb07a9``
     - ``c3e3211``
   * - Cells
     - 50,429
     - 75,052
   * - Registers
     - 13,206
     - 15,383
   * - Area (um\ :sup:`2`)
     - 143,754
     - 166,404
   * - fakeregfile_128x64 macros
     - 56
     - 128
   * - ``s2_bypass_reg`` to ``s3_slice_reg`` or ``s3_walk_rec_reg`` (depth)
     - 47.1 ps (37)
     - 71.1 ps (37)
   * - Worst path (depth)
     - ``s2_bypass_reg`` to ``s3_cqe_valid_reg``, 40.0 ps (36)
     - ``s_wb_slot`` to ``s_wb_ready``, 45.0 ps (14)

The execute stage is not longer than before. The new worst path is the
writeback handshake, which looks up the pending bits of the slot named by
``s_wb_slot`` (a 1,024 to 1 select) before ``s_wb_ready``. It is an input to
output path, and in the whole top the cache drives ``s_wb_slot`` and takes
``s_wb_ready`` with the other owners in the same cycle, so the whole top may
be tighter there. The 72 added macros hold the REWIND, ADVANCE, CREDIT, QPN
and count words of 1,024 slots and the FIFO of slot numbers. The 400G build
of the unit and the whole top were not synthesized with this RTL.

Requester completion search table
---------------------------------

``make synth-units UNITS=bsr_req_comp BUILD=200g`` on commit ``c7727a3``
(the search table of ``bsr_req_comp``) meets 2,083 ps with 46.6 ps of
slack. The same command on commit ``c6ba329`` gives 63.0 ps.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``c6ba329``
     - ``c7727a3``
   * - Cells
     - 74,663
     - 75,027
   * - Registers
     - 15,416
     - 15,535
   * - Area (um\ :sup:`2`)
     - 166,413
     - 166,451
   * - ``s2_bypass_reg`` to ``s3_slice_reg`` or ``s3_walk_rec_reg`` (depth)
     - 66.2 ps (39)
     - 59.5 ps (37)
   * - ``s_comp_data`` to the free list words (depth)
     - not among the ten worst paths
     - 55.5 ps (32)
   * - Worst path (depth)
     - ``s_wb_slot`` to ``s_wb_ready``, 63.0 ps (13)
     - ``s_wb_slot`` to ``s_wb_ready``, 46.6 ps (13)

The execute stage has the same logic as before, and its path differs only
in how the synthesis mapped it. The search table adds twelve slot compares
between ``s_comp_data`` and the admission of an item, so the path from an
item's slot through the append turn to the free list pop is now among the
worst. The writeback handshake path has no new logic. Its slack fell
because the synthesis sized one gate on it, which drives 48 pins, as an
``OR3x2`` where it had used an ``OR3x4``.

``make synth-units UNITS=bsr_req_comp BUILD=400g`` gives 39.4 ps on commit
``c7727a3`` and 56.4 ps on commit ``c6ba329``. The worst path of the 400G
unit is now the item admission, from ``s_comp_data`` through the search
table to ``s_ap_ready`` (depth 9), and the execute stage paths from
``s2_bypass_reg`` have 56.6 ps where they had 72.2 ps.

``make synth`` of the whole top on commit ``c7727a3`` meets 2,083 ps in both
builds. The 200G build has 21.8 ps of slack (1,388,189 cells), and its worst
path runs from ``u_req_tx.u_sess.u_seg.s2_tx_reg`` to ``s3_rem_reg``. No
path of ``u_req_comp`` is among the twelve worst paths of its estimate. The
400G build has 40.2 ps (1,485,572 cells), on ``u_req_comp.u_pipe.s2_bypass_reg``
to ``s3_walk_rec_reg``. On commit ``cc1d40a``, whose RTL is the same as that
of ``c6ba329``, the 200G build missed by 6.8 ps on that path and the 400G
build had 44 ps.

Reset fanout
------------

``make reset-report`` elaborates ``bsr_top`` of each build with Yosys
(``read_slang``, the macro models as black boxes), folds every synchronous
reset into its flop and counts register bits per unit instance. The script is
``syn/reset_report.py``, and its files go to ``build/reset_report``. It fails
when the elaboration fails, when the netlist cannot be read, when a clocked
cell is of a type it does not know, or when a flop drives a net without a
name. One build took 9 to 20 minutes on a loaded machine, most of it in the
elaboration. The counts are taken before synthesis, which removes constant
and unread bits, so they differ from the register counts of the netlist.

.. list-table:: Columns
   :header-rows: 1
   :widths: 18 82

   * - Column
     - Bits counted
   * - Reset
     - Flops whose synchronous reset is driven by ``rst``, directly or
       through a reset register
   * - Reset logic
     - Flops and array bits without a reset of their own, whose data, enable
       or write logic reads ``rst``
   * - From pin
     - Bits of the two columns above whose reset logic reaches the ``rst``
       pin without passing through a register
   * - No reset
     - Flops whose logic never reads ``rst``
   * - Array
     - Arrays with a write port (flop FIFOs and RAMs below the macro limit),
       which are never reset
   * - Copies
     - Reset registers, which load ``rst`` and nothing else

The figures below were measured with ``make reset-report`` on the RTL of
commit ``8d373df``. The arbiters of the memory check ports,
``u_cmd_merge`` and the error counter of ``bsr_top`` hold the other 14 reset
bits of the total. In that RTL ``rst`` goes straight to every unit, so every
bit that reads it is also counted from the pin.

.. table:: Register bits of ``bsr_top`` 200G, RTL of commit ``8d373df``

   ================  =======  ===========  =========  =========  =======
   Instance            Reset  Reset logic   From pin   No reset    Array
   ================  =======  ===========  =========  =========  =======
   ``u_cc``              127        4,473      4,600      2,196    4,597
   ``u_cq``              506       19,555     20,061        696   25,848
   ``u_csr``             531        4,280      4,811        400   14,080
   ``u_dma``             685        7,251      7,936      4,684    9,112
   ``u_mpt``           5,326        1,954      7,280      4,149   22,100
   ``u_qpc``           1,706       53,637     55,343        319   51,081
   ``u_req_comp``        348        9,207      9,555      2,126    8,036
   ``u_req_tx``        1,373       19,823     21,196      3,540   23,500
   ``u_resp_rd``         743       20,298     21,041        543   24,732
   ``u_resp_rx``       2,240       12,918     15,158      2,374    7,228
   ``u_rx_parse``        743        1,420      2,163     10,016    2,212
   ``u_sched``           320        1,376      1,696        194    4,624
   ``u_timer``         1,878          846      2,724      9,500   30,720
   ``u_tx_encap``        367        1,396      1,763     19,455       40
   Total              16,907      158,434    175,341     60,192  227,910
   ================  =======  ===========  =========  =========  =======

The 400G totals are in the next table. Most bits that read ``rst`` are not
reset at all. They are array bits and data flops whose
write enable includes a ready or ``live`` term built from ``rst``. Those terms
put the reset into the data paths and load the reset net as much as the
resets themselves.

After ``rst`` was registered once for each unit in ``bsr_top`` (see the reset
section of ``doc/interface.rst``), the same target gives these totals:

.. table:: Register bits of ``bsr_top`` before and after the reset registers

   =====  ===========  =======  ===========  =========  =========  =======  ======
   Build  RTL            Reset  Reset logic   From pin   No reset    Array  Copies
   =====  ===========  =======  ===========  =========  =========  =======  ======
   200G   ``8d373df``   16,907      158,434    175,341     60,192  227,910       1
   200G   After         16,637      158,613         10     60,572  227,910      16
   400G   ``8d373df``   16,906      165,150    182,056     83,013  231,536       1
   400G   After         16,637      165,328         10     83,393  231,536      16
   200G   ``a39a228``   17,046      162,259         10     61,526  232,742      17
   400G   ``a39a228``   17,100      168,961         10     82,904  237,136      17
   =====  ===========  =======  ===========  =========  =========  =======  ======

The ``rst`` pin now loads the 15 reset registers, the 10 bits of the input
stage of ``bsr_rx_parse``, which must take a beat in the first cycle after
reset, and the gates that hold the port handshakes low in the first cycle of
reset. Each reset register drives one unit. The copy counted before the change
is ``live_reg`` of ``bsr_tx_encap``, which loads ``rst`` alone. In
``bsr_sched`` and ``bsr_tx_encap`` the fields that a valid bit guards lost
their reset (194 and 191 reset bits at 200G, down from 320 and 367). The
rows of commit ``a39a228`` are the RTL after the other units dropped the
reset of their guarded data as well and after the receive WQE pool was added. The
reset and reset logic columns grew slightly, because the pool's epochs,
credits and lists are control state with a reset, and they outweigh the data
registers whose reset was removed.

Unit boundaries
---------------

These outputs ran logic of one unit straight into the logic of another, and
now leave from registers:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Output
     - Change
   * - Statistics pulses of every unit (``stat_*``)
     - ``bsr_top`` registers all 32 pulses once (``stat_inc_reg``) before
       the counters of ``bsr_csr``. A counter then moves one cycle later.
       Before, the verdict logic of ``bsr_rx_parse`` (17 cells from
       ``cfg_fwrx_cons`` to ``stat_rx_no_room``), the eviction logic of
       ``bsr_qpc`` and the NAK logic of ``bsr_resp_rd`` (15 and 18 cells in
       the unit results above) ran on into the counter adders, as did the error sum of ``bsr_top`` and every stat
       taken from a handshake between two units.
   * - ``bsr_rx_parse``: ``m_fw_wr_req_addr``
     - The slot and data addresses of the firmware receive ring are formed
       one cycle ahead in ``bsr_rx_parse_fw``. Before, the path from
       ``cfg_fwrx_log`` to this output was 15 cells.
   * - ``bsr_tx_encap``: ``m_fw_rd_req_addr`` and ``m_fw_rd_req_len``
     - The entry address, the second page address and the second length of
       the firmware transmit ring are formed one cycle ahead in
       ``bsr_tx_encap_fw``. Before, the paths from ``cfg_fwtx_log`` (14
       cells) and ``u_fw.addr_reg`` (19 cells) ended at this output.

The figures before the change are from ``make synth-units BUILD=200g
UNITS="bsr_cmd_merge bsr_sched bsr_rx_parse bsr_tx_encap"`` with the raised
memory limit, where each path ends at the unit's output. Of the ten worst
paths of that run, the one left through an output is ``s_rsp_td_data`` to
``s_rsp_td_ready`` of ``bsr_tx_encap`` (8 cells), where the grant of a
responder descriptor depends on whether its opcode is an ACK.
``bsr_cmd_merge`` passes commands through two cells (``s_err_valid`` to
``m_cmd_qpn``). The ready outputs of ``bsr_sched`` were not examined path by
path. The whole top was not synthesized with this RTL, so the depth of these
paths inside the receiving units was not measured.

RAM macros
----------

``bsr_ram_sp`` and ``bsr_ram_1r1w`` build every array of more than 4,096 bits
from a grid of macros of one kind. Single-port arrays use the fakeram7 kinds,
and arrays with one read and one write port use the fakeregfile kinds. The
wrapper picks the kind at elaboration as the one with the least total cost,
where every macro costs its Liberty area plus the ring of the 2 um halo that
the floorplan keeps free around it (``MACRO_PLACE_HALO`` in
``syn/config.mk``). For a macro of W x H um the ring is 4(W + H) + 16 um\ :sup:`2`.
Both wrappers take this cost and the search from ``rtl/lib/bsr_ram_macro_cost.vh``
and keep only their own table of kinds.
Without the halo term a narrow array is cut into many small macros. For
example, a ``fakeram7_64x28`` has 75 um\ :sup:`2` of area and 98 of halo,
so a timer bank of 256 x 216 bits took 32 of them (2,400 um\ :sup:`2`) where
one ``fakeram7_256x256`` (2,752) now takes less floor.

No register file is larger than 128 words of 64 bits, so an array with
separate read and write ports still takes one macro for every 8 Kbit, and a
narrow one leaves the rest of each 64-bit word unused. For a narrow FIFO you
can avoid that waste with ``bsr_fifo_packed``, which has the ports of
``bsr_fifo_ram`` and a ``PACK`` parameter. It gathers ``PACK`` pushed entries into one word before it
writes the RAM and hands out the entries of a read word one per pop, so the
RAM is ``DEPTH / PACK`` words of ``PACK x WIDTH`` bits. It takes one push and
one pop per cycle, and ``m_data`` leaves from a register. It holds the ready
FIFO and the calendar's free list of ``bsr_sched`` (four entries a word), the
free record list of ``bsr_req_comp`` (four a word, 16 macros where a plain
FIFO took 64, from a synthesis of the 8,192 x 13 FIFO alone) and the fence
queue of ``bsr_resp_rd`` (two a word, 4 macros where it took 8, counted by
the wrapper's rule). These two changes came after the whole-top runs below
and were not synthesized in the top.

The macro counts below come from these commands, run once on the RTL of
commit ``8d373df``, before the halo term, and once on the RTL with it. You
can repeat them from the repository root:

.. code-block:: sh

   export SYNTH_MEMORY_MAX_BITS=65536
   tools/synth_units.py --jobs 1 rtl/bsr_200g.f build/synth/200g bsr_top
   tools/synth_units.py rtl/bsr_200g.f build/synth_units/200g \
       bsr_timer bsr_mpt bsr_resp_rx
   tools/synth_units.py rtl/bsr_400g.f build/synth_units/400g \
       bsr_timer bsr_mpt bsr_resp_rx

The halo term changes the macro kind of three instances only, as a listing
of the kind chosen for every RAM instance of both builds showed. The 200G
figures are from whole-top runs before and after the change. The whole 400G
top was not synthesized, so its totals are the 3,535 macros of commit
``703a238`` above, less the old macros of the three instances, plus the new
ones from the 400G unit runs.

.. list-table:: RAM macros by instance
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Instance
     - 200G before
     - 200G after
     - 400G before
     - 400G after
   * - ``u_timer.g_bank[*].u_bank.u_rows``, 32 banks
     - 1,024 fakeram7_64x28
     - 32 fakeram7_256x256
     - 1,024 fakeram7_64x28
     - 32 fakeram7_256x256
   * - ``u_mpt.g_table[*].u_copy``, 2 copies
     - 256 fakeram7_128x64
     - 32 fakeram7_256x256
     - 256 fakeram7_128x64
     - 32 fakeram7_256x256
   * - ``u_resp_rx.u_place.u_job_table``
     - 30 fakeregfile_32x46
     - 11 fakeregfile_64x64
     - 30 fakeregfile_32x46
     - 11 fakeregfile_64x64
   * - Every other instance
     - 1,786
     - 1,786
     - 2,225
     - 2,225
   * - ``bsr_top``
     - 3,096
     - 1,861
     - 3,535
     - 2,300

The 200G top after the change has 1,291,788 cells and an area of 835,731
um\ :sup:`2` (826,072 before), and meets the clock with 40 ps of slack on the
path from ``u_req_tx.u_sess.u_seg.s3_offset_reg`` to ``s4_laddr_low_reg``
(36 cells). Before the change it met it with 56 ps, on the path from
``u_req_comp.s2_bypass_reg`` to ``s3_walk_rec_reg``. Neither path passes a
RAM whose macros changed. The unit runs give the area and slack below (area
in um\ :sup:`2`, including the macros). The timer grows by the larger macros, and its worst
path without layout buffers improves from −1,369 ps to −228 ps, because the
row write data now fans out to one macro per bank instead of 32.

.. list-table:: Units with changed RAMs
   :header-rows: 1
   :widths: 20 12 17 17 17 17

   * - Unit
     - Build
     - Area before
     - Area after
     - Slack before (ps)
     - Slack after (ps)
   * - ``bsr_timer``
     - 200G
     - 108,840
     - 118,483
     - 6
     - 8
   * - ``bsr_mpt``
     - 200G
     - 115,270
     - 114,739
     - 7
     - 7
   * - ``bsr_resp_rx``
     - 200G
     - 130,589
     - 130,495
     - 47
     - 25
   * - ``bsr_timer``
     - 400G
     - 108,840
     - 118,483
     - 6
     - 8
   * - ``bsr_mpt``
     - 400G
     - 115,347
     - 114,764
     - 8
     - 1
   * - ``bsr_resp_rx``
     - 400G
     - 187,064
     - 187,064
     - 50
     - 34

In both runs the worst path of ``bsr_resp_rx`` runs from
``u_place.u_post_queue.rd_ptr_reg`` to an output port (``m_wr_req_ring``
before, ``m_wnote_valid`` after). Layout has not been run with the new
macros, so the floor that the halo term saves is an estimate.

The record and link RAMs of ``bsr_req_comp`` are single-port RAMs, because
an append writes both in its own read stage cycle, in which no record is
read (see ``doc/design/req_comp.rst``, section Record pool). You can measure
the unit with these commands:

.. code-block:: sh

   make synth-units UNITS=bsr_req_comp
   make synth-units UNITS=bsr_req_comp BUILD=400g

The before columns are the RTL of commit ``82c76dc``, where both RAMs had a
read and a write port. The macros are the same in both builds.

.. list-table:: RAM macros of ``bsr_req_comp``
   :header-rows: 1
   :widths: 40 30 30

   * - Instance
     - Before
     - After
   * - ``u_pipe.u_rec_ram``, 8,192 x 292
     - 320 fakeregfile_128x64
     - 32 fakeram7_2048x39
   * - ``u_pipe.u_next_ram``, 8,192 x 13
     - 64 fakeregfile_128x64
     - 4 fakeram7_2048x39
   * - ``u_pipe.u_slice_ram`` and ``u_queues.u_free_fifo.u_ram``
     - 56 fakeregfile_128x64
     - 56 fakeregfile_128x64
   * - ``bsr_req_comp``
     - 440
     - 92

.. list-table:: ``bsr_req_comp`` alone, area in um\ :sup:`2` including the macros
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - Build
     - Cells before
     - Cells after
     - Area before
     - Area after
     - Slack before (ps)
     - Slack after (ps)
   * - 200G
     - 53,852
     - 42,665
     - 129,042
     - 142,900
     - 25
     - 38
   * - 400G
     - 55,149
     - 44,405
     - 129,129
     - 142,973
     - 78
     - 19

The macros of the two RAMs grow from 105,600 um\ :sup:`2` to 120,744,
because a fakeram7 macro has about a quarter more area per bit than a
fakeregfile macro (3,354 um\ :sup:`2` for 79,872 bits against 275 for 8,192).
The standard cells shrink by about 1,300 um\ :sup:`2`, so the unit grows by
about 13,900. Counted with the halo ring, the two RAMs take 148,238
um\ :sup:`2` of floor instead of 176,195. The link RAM uses 13 of the 39 bits
of each word. After the change the worst path runs through the execute
stage, from ``u_pipe.s2_bypass_reg`` to ``u_pipe.s3_credit_post_reg`` (200G,
35 cells) and to ``u_pipe.s3_cqe_valid_reg`` (400G, 39 cells). Neither RAM
appears among the 200 worst endpoints of either run, nor as the start of
their paths. Before, the 400G worst path ran from the read row of
``u_pipe.u_next_ram`` to ``u_pipe.s3_walk_rec_reg`` (41 cells). The whole top
was not synthesized with this change.

Configuration copies on single-port macros
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three RAMs that only fills write were moved from register files to
single-port macros. The address vector of ``bsr_tx_encap`` and the
configuration copy of ``bsr_resp_rd`` keep their shape. The configuration
copy of ``bsr_req_tx`` holds two slots in each word (512 x 242 bits), because
1,024 words of 121 bits would take 16 ``fakeram7_128x64``, as many macros as
before and more area. The figures come from ``make synth-units BUILD=200g
UNITS=<unit>`` on the RTL before and after the change. None of the three RAMs
depends on the build, so the 400G build was not run.

.. list-table:: RAM macros of the changed instances, 200G
   :header-rows: 1
   :widths: 40 30 30

   * - Instance
     - Before
     - After
   * - ``bsr_req_tx``: ``u_items.u_slice.u_cfg_ram``
     - 16 fakeregfile_128x64
     - 2 fakeram7_256x256
   * - ``bsr_resp_rd``: ``u_cfg_ram``
     - 8 fakeregfile_128x64
     - 4 fakeram7_256x32
   * - ``bsr_tx_encap``: ``u_av``
     - 56 fakeregfile_128x64
     - 8 fakeram7_256x256

Every other RAM instance of the three units kept its kind and count. Area is
in um\ :sup:`2` and includes the macros.

.. list-table:: Units with single-port configuration copies, 200G
   :header-rows: 1
   :widths: 16 10 10 12 12 40

   * - Unit
     - Macros before
     - Macros after
     - Area before
     - Area after
     - Slack before and after (ps)
   * - ``bsr_req_tx``
     - 174
     - 160
     - 61,702
     - 62,867
     - 25, then 39 on ``u_sess.u_seg.s2_tx_reg`` to ``s3_rem_reg`` (34)
   * - ``bsr_resp_rd``
     - 120
     - 116
     - 50,058
     - 49,208
     - −11, then −47 on ``u_serve.u_jobs.valid_reg`` to ``s_rsp_ready`` (27)
   * - ``bsr_tx_encap``
     - 102
     - 54
     - 29,718
     - 36,202
     - 4, then 31 on ``cfg_fwtx_log`` to ``u_fw.entry_addr_reg`` (34)

The worst path of ``bsr_resp_rd`` is the same register to output path in
both runs, and it does not reach the configuration RAM. The input to output
path from ``cfg_resp_base`` to ``m_ring_rd_req_addr``, which the change does
not touch, moved from 6.7 ps to −26.2 ps between the two runs, so the
difference is within the spread of the estimate. The single-port macros have
more area per bit than the register files, so the address vector grows the
encapsulation unit by about 6,500 um\ :sup:`2` while it drops 48 macros and
their halo rings. The run of ``bsr_tx_encap`` now warns that the writeback
half of its ``bsr_slice_port`` is never loaded, because the address vector is
never written back.

The whole top was not synthesized with this change.

CQ configuration table on a single-port macro
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CQ configuration RAM of ``bsr_cq`` (``u_ring.u_cfg``) is a single-port
RAM, because only a CQ table write changes it and the write uses the port in
the cycle in which the pipeline takes it (see ``doc/design/cq.rst``, section
CQ table). The MSI-X arrays of ``bsr_csr`` are built from flops, and the
slice RAMs of ``bsr_cc`` are written by every item, so neither was changed.
The CQ table depends on no build option, so only the 200G build was
measured, with this command on the RTL of commit ``68dff8f`` (before) and
with the change (after):

.. code-block:: sh

   make synth-units UNITS=bsr_cq

.. list-table:: RAM macros of ``bsr_cq``
   :header-rows: 1
   :widths: 40 30 30

   * - Instance
     - Before
     - After
   * - ``u_ring.u_cfg``, 4,096 x 77
     - 64 fakeregfile_128x64
     - 4 fakeram7_2048x39
   * - ``u_ring.u_state``, 4,096 x 35
     - 32 fakeregfile_128x64
     - 32 fakeregfile_128x64
   * - ``bsr_cq``
     - 96
     - 36

.. list-table:: ``bsr_cq`` alone, 200G, area in um\ :sup:`2` including the macros
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Cells before
     - Cells after
     - Area before
     - Area after
     - Slack before (ps)
     - Slack after (ps)
     - Depth before, after
   * - 104,451
     - 102,947
     - 41,946
     - 37,507
     - 6
     - −89
     - 26, 28

In both runs the worst path runs from the read pointer of a wait queue of
``u_in`` (``u_in.g_queue[1].u_queue.rd_ptr_reg``) to the ``s_qperr_ready``
output, timed against 600 ps of output delay, and it does not pass the CQ
table. After the change it misses the clock by 89 ps. The worst path between
registers has 20 ps of slack after the change, from ``u_ring.p1_cqn_reg`` to
``u_ring.u_event_fifo.count_reg`` (34 cells), and 98 ps before, from the same
read pointer to the known-bit read register of ``u_ring`` (29 cells). The
tool trades spare time for area, so neither figure is a real margin. The
whole top was not synthesized with this change. By the per-instance count
above, its 200G total would fall from 1,661 macros to 1,601.

Whole top with the receive WQE pool
-----------------------------------

The RTL of commit ``038892f`` adds the shared receive WQE pool of
``bsr_resp_rx``, the reset registers of ``bsr_top`` and the halo term of the
macro choice. Both builds were synthesized whole with the commands of the
whole-top result after the execute split above.

.. list-table:: Whole top, RTL of commit ``038892f``
   :header-rows: 1
   :widths: 12 10 10 32 8 28

   * - Build
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - 1,311,889
     - 798,419
     - 1,713: 64 fakeram7_256x256, 1,489 fakeregfile_128x64,
       105 fakeregfile_32x46, 55 fakeregfile_64x64
     - 31
     - ``u_dma.u_rd.out_data_reg`` to ``u_resp_rd.u_atomic.dr_orig_reg`` (33)
   * - 400G
     - 1,404,126
     - 885,502
     - 2,012: 64 fakeram7_256x256, 1,731 fakeregfile_128x64,
       154 fakeregfile_32x46, 63 fakeregfile_64x64
     - 20
     - ``u_dma.u_rd.out_data_reg`` to ``u_resp_rd.u_atomic.dr_orig_reg`` (32)

The pool takes the place of ``u_rq_window_ram`` (200 macros at 200G, 392 at
400G) with two pool copies of 16 macros each (32 at 400G), a free list of 4
(8) and a refill list of 8, and the context RAM grows from 72 macros to 80
(96). No array is built from flops above 4,096 bits in either build, so
``make synth`` also runs with the shipped limit. The commits after
``038892f`` split files, moved the reset off data registers and registered
the payload read tag of ``bsr_resp_rd``. The changed units were synthesized
alone with ``make synth-units`` at 200G, each on its own RTL before the
merge (``bsr_resp_rd`` on commit ``00e46c4``), but the whole top was not
synthesized again. A unit run puts 600 ps of delay on every port, so a path
from an input to an output has 883 ps of logic time, which is why the two
misses below are port to port paths.

.. list-table:: Units synthesized alone after the file splits, 200G
   :header-rows: 1
   :widths: 18 10 72

   * - Unit
     - Slack (ps)
     - Worst path (depth)
   * - ``bsr_req_comp``
     - 65
     - ``u_pipe.u_next_ram`` read row to ``u_pipe.s3_walk_rec_reg`` (38)
   * - ``bsr_resp_rx``
     - 53
     - ``u_pipe.u_srq_ram`` read row to the ``u_pipe.u_ctx_ram`` write (33)
   * - ``bsr_qpc``
     - 34
     - ``s_wr_done_seq`` to ``m_cmd_done_valid`` (16)
   * - ``bsr_csr``
     - 58
     - ``u_rd.r1_addr_reg`` to ``u_rd.u_r_skid.m_data_reg`` (42)
   * - ``bsr_cq``
     - 32
     - ``u_in.g_queue.u_queue.rd_ptr_reg`` to ``s_qperr_ready`` (24)
   * - ``bsr_dma``
     - 27
     - ``s_rd_req_valid`` to ``s_rd_req_ready`` (12)
   * - ``bsr_mpt``
     - 7
     - ``g_table.u_copy`` read row to ``u_check.s2_off3_reg`` (29)
   * - ``bsr_req_tx``
     - −0.1
     - ``u_sess.u_seg.s3_offset_reg`` to ``s4_raddr_low_reg`` (34), a path
       that the split did not change
   * - ``bsr_resp_rd``
     - −13.6
     - ``s_wr_done_seq`` to ``s_rsp_ready`` (15)

Host master with shared IDs
---------------------------

The 1,024-write window and the shared ARIDs changed only ``bsr_dma``, which
was synthesized alone in both builds with
``make synth-units UNITS=bsr_dma BUILD=200g`` and ``BUILD=400g``. Both builds
meet the clock. The owner RAM of the write window and the read slot table
(1,024 x 11 and 1,024 x 12 bits) take 8 macros each, beside the W queue of
``u_wdata``. The tables of ``bsr_cq`` and ``bsr_resp_rd`` that map a write
number to its owner grew from 256 to 1,024 entries with the window, but those
units were not synthesized again.

.. list-table:: ``bsr_dma`` alone
   :header-rows: 1
   :widths: 10 10 10 24 8 38

   * - Build
     - Cells
     - Area
     - RAM macros
     - Slack (ps)
     - Worst path (depth)
   * - 200G
     - 53,036
     - 13,056
     - 16 fakeregfile_128x64, 13 fakeregfile_32x46
     - 6
     - ``u_rd.rq_id_reg`` to ``s_rd_req_ready`` (17)
   * - 400G
     - 79,210
     - 18,066
     - 16 fakeregfile_128x64, 26 fakeregfile_32x46
     - 8
     - ``s_wr_req_valid`` to ``u_wr.st_host_beats_reg`` (20)

The 200G worst path runs from a client's request register through the
lookup of its ID, the arbiter and the grant back to the ready outputs, timed
against 600 ps of port delay. The path into ``u_rd.full_reg`` has 10 ps at
200G and 59 ps at 400G.

Completion waits and CQE pairing
--------------------------------

The RAM wait queues and the CQE pairing stage of ``bsr_cq`` (see
``doc/design/cq.rst``) were synthesized for the 200G build only, with this
command on the RTL of commit ``5805ced``:

.. code-block:: sh

   make synth-units UNITS=bsr_cq BUILD=200g

The before column is the last recorded run of the unit, the CQ configuration
table on a single-port macro above. The unit was not synthesized again on the
commit just before the change.

.. list-table:: RAM macros of ``bsr_cq``
   :header-rows: 1
   :widths: 50 25 25

   * - Instance
     - Before
     - After
   * - ``u_ring.u_cfg``, 4,096 x 77
     - 4 fakeram7_2048x39
     - 4 fakeram7_2048x39
   * - ``u_ring.u_state``, 4,096 x 35
     - 32 fakeregfile_128x64
     - 32 fakeregfile_128x64
   * - ``u_ring.u_pair.u_table``, hold table, 4,096 x 314
     -
     - 18 fakeram7_2048x39
   * - ``u_ring.u_pair.u_holds``, hold order, 1,024 x 28
     -
     - 8 fakeregfile_128x64
   * - ``u_in`` spill queues of sources 0 and 1, 512 x 231 each
     -
     - 32 fakeregfile_128x64
   * - ``u_eq.u_fire_fifo`` and ``u_eq.u_irq_fifo``, 512 x 34 and 512 x 22
     -
     - 8 fakeregfile_128x64
   * - ``u_owner_map``, 1,024 x 14 (256 x 14 in flops before)
     -
     - 8 fakeregfile_128x64
   * - ``bsr_cq``
     - 36
     - 110: 22 fakeram7_2048x39, 88 fakeregfile_128x64

The change adds 74 macros. The held bits of the pairing stage (64 x 64) stay
in flops.

.. list-table:: ``bsr_cq`` alone, 200G, area in um\ :sup:`2` including the macros
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Cells
     - Registers
     - Area
     - Slack (ps)
     - Depth
   * - 122,403
     - 32,386
     - 116,042
     - −40
     - 26

The worst path is the one of the earlier runs, from the read pointer of the
requester's flop wait queue (``u_in.g_queue[0].u_queue.rd_ptr_reg``) to the
``s_qperr_ready`` output, timed against 600 ps of output delay. It misses by
40 ps against 89 ps before. The worst path between registers has 84 ps of
slack, from ``u_ring.p1_cqn_reg`` to the write data of ``u_ring.u_state``
(32 cells). The paths of the pairing stage are not among the ten worst. The
whole top was not synthesized with this change.

Structural changes proved equal
-------------------------------

A change that only restructures a unit is proved equal to the RTL before it
with the equivalence checker. The netlist of the changed unit, from
``make equiv-unit``, is checked against the word-level reference of the unit
as it was, with registers free.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Unit
     - Change
     - Result
   * - ``bsr_req_tx_items_slice``, 200G
     - The fill state comes from the slice port instead of a register of its
       own that followed it
     - equal

Not run
-------

* Hold timing in synthesis, which times setup only. Layout times both
  (section Layout).
* Layout of ``bsr_top`` and of the units outside the layout list (section
  Layout).
* An equivalence check of the whole-top netlists, which are too large for
  the checker in one piece. The units are checked one by one instead.
* The fast corner in synthesis.
* The units of the 400G build as their own tops, except ``bsr_dma``.
* ``bsr_cc`` and ``bsr_timer``, which are in neither file list.
* Builds at higher effort or for speed, which would give the real margin of
  the units that meet the clock.
