Implementation
==============

Cagayan-FEC is implemented on the ASAP7 PDK with the OpenROAD flow scripts (ORFS) and the
RVT standard cells. There is one clock, ``clk``, at 320 MHz (3,125 ps). Every unit and both
tops are run from the same design config (``syn/config.mk``) and the same SDC
(``syn/cgf.sdc``). The make fragment ``dv/syn/syn.mk`` picks the top and calls ORFS, and
``syn/sta.tcl`` times the netlist with OpenSTA. Builds go under
``build/synth``, and nothing from there is committed.

Flow
----

Synthesis is the ORFS ``synth`` stage. Yosys reads the RTL through its slang frontend, maps
the flops with ``dfflibmap`` and maps the logic with ABC against the slow-corner libraries at
the clock period taken from the SDC. The netlist is then timed by ``syn/sta.tcl``, which
reports setup at the slow corner and hold at the fast corner with ideal clocks and no wire
load. Slack measured this way is optimistic, so a unit should keep some margin for placement
and routing.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it runs
   * - ``make synth-<unit>``
     - Flat synthesis and timing of ``cgf_<unit>``. Every run reads the whole RTL and slang
       elaborates only the named module, so ``<unit>`` can be any module below a unit as
       well (``synth-regen_link``, ``synth-itr_state``). The summary and
       ``build/synth/<unit>/timing.txt`` give the figures in the results tables.
   * - ``make synth-<unit>-small``
     - The same at the reduced size (```define CGF_SMALL``).
   * - ``make synth-units``
     - The units one after the other.
   * - ``make synth-itr-own``
     - The scheduler ``cgf_itr`` with ``cgf_itr_state`` and ``cgf_itr_flip`` as black
       boxes.
   * - ``make synth``, ``make synth-regen``
     - The terminal and regenerator tops with every unit as a black box (see below).
   * - ``make sta-<unit>``
     - Timing again on the last netlist of a run (``sta-term`` and ``sta-regen`` for the
       tops), after a change to the SDC or to ``syn/sta.tcl``.
   * - ``make pnr-<unit>``, ``make pnr-<unit>-small``
     - The stock ORFS flow to a routed block (``finish``) for one module, then
       ``scripts/pnr_report.py`` on its reports.
   * - ``make gls-csr``, ``make gls-regen_link``
     - The netlist of ``cgf_csr`` or ``cgf_regen_link`` in Icarus Verilog beside the RTL,
       from X (see the gate-level section).
   * - ``make gls-reset-<run>``
     - A synthesized netlist from X in Icarus, checked for known control outputs after reset
       (see "Reset from X").
   * - ``make gls-top-<unit>``, ``make gls-top``, ``make gls-regen``
     - One top-level test with a unit's synthesized netlist in place of its RTL (see
       "Gate-level top tests").
   * - ``make pnr``
     - Every layout of ``PNR_LAYOUTS`` one after the other, failing if any of them fails.
   * - ``make test-asap7-ram``
     - The RAM wrappers for ASAP7 with the macro models against a reference array. This one
       is part of ``make test``.

``FLOW_HOME`` must point at the ORFS ``flow`` folder. A synthesis run uses two threads
(``SYNTH_THREADS``) and at most 8 GB of virtual memory (``SYNTH_MEM_KB``), and a layout run
three threads (``PNR_THREADS``) and 14 GB (``SYNTH_PNR_MEM_KB``), because the machines are
shared. ``TMPDIR`` is set to ``/tmp`` for every run, because ABC can hang on a long
temporary path.

Config
------

.. list-table:: ``syn/config.mk``
   :header-rows: 1
   :widths: 32 68

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``
     - The RTL uses constant functions and generate blocks that slang elaborates the same way
       as the lint run.
   * - ``SYNTH_ARGS = -noabc``
     - ORFS runs its own ABC pass with the timing script after the generic synthesis, so the
       generic pass is left out.
   * - ``ADDER_MAP_FILE`` empty
     - Adders are mapped by ABC together with the rest of the logic instead of being
       extracted into full-adder cells.
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - Setup is closed at the slow corner (SS, 0.63 V, 100 C) and hold at the fast corner
       (FF, 0.77 V, 25 C).
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - The platform's NLDM libraries for the corner plus the macro libraries. The fakeram
       and fakeregfile libraries exist for one typical corner only, so the same macro timing
       is used at both corners.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - All twelve macros that the RAM wrappers can pick.
   * - ``MACRO_PLACE_HALO = 2 2``
     - The buffer needs several hundred macros, and the platform default of 10 um would
       leave little room between them.
   * - ``GDS_ALLOW_EMPTY = fake.*``
     - The fake macros have no layout.
   * - ``VERILOG_DEFINES``
     - ``-D CGF_SMALL`` for the reduced builds, empty otherwise.
   * - ``SYNTH_BLACKBOXES``, ``SYNTH_CANONICALIZE_TCL``
     - The units that a top run keeps as black boxes, and ``syn/cut_units.tcl``, which cuts
       them out after elaboration (see below).
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_corners.tcl``, which writes setup, hold and power of the routed block for
       each corner into ``6_corners.rpt``. The final report of ORFS gives the worst slack
       over both corners together.
   * - ``SYNTH_MEMORY_MAX_BITS = 32768``
     - Synthesis stops if a larger array reaches Yosys as a memory. Yosys also counts
       constant tables as memories (the frame plan in ``cgf_txf`` is 256 x 30 and the
       cubic root table is 1,024 x 21), so the limit is set above them. A writable array
       between 4,096 and 32,768 bits that bypasses the wrappers is therefore not caught here,
       and the memory table in ``1_2_yosys.log`` has to be read.

Constraints
-----------

The clock is 3,125 ps on ``clk``. A unit port is driven or captured by a flop in the
neighbouring unit, so a path from a flop of one unit to a flop of the next is cut in two at
the pins, and the two halves must add up to the period. We split it three ways: the driving
unit has 625 ps up to its output pin, the wires and the glue of ``cgf_core`` and the tops have
625 ps between the pins, and the receiving unit has the remaining 1,875 ps from its input pin.
Every data input of a unit therefore gets a maximum delay of 1,250 ps and every output a
maximum output delay of 2,500 ps. For hold an output may change no earlier than 25 ps after
the edge, about the clock to output of a flop at the fast corner, and every input is timed
against that (minimum input delay 25 ps, minimum output delay -25 ps). A unit whose outputs
leave from flops meets its output budget with room to spare, and a path from an input
straight to an output gets no time at all under these budgets.

.. list-table:: Port budgets of ``syn/cgf.sdc`` (maximum delays, the minimum is 25 ps in and -25 ps out)
   :header-rows: 1
   :widths: 40 15 15 30

   * - Ports
     - Input delay
     - Output delay
     - Time inside the unit
   * - Every unit port (default)
     - 1,250 ps
     - 2,500 ps
     - 1,875 ps from an input, 625 ps to an output
   * - Ports of ``cgf_term_top`` and ``cgf_regen_top``
     - 625 ps
     - 625 ps
     - 2,500 ps either way, with 625 ps left outside on each side
   * - Output on a path across the unit: ``s_axis_tready``, ``txf_enc_clear`` and
       ``sts_fec_mode_tx`` of ``cgf_txf``, ``prdata`` and ``pslverr`` of ``cgf_csr``,
       ``rvt_flip_map`` of ``cgf_rvt``
     - 1,250 ps
     - 1,250 ps
     - 625 ps from input to output
   * - Input after such a path: ``txf_enc_clear`` of ``cgf_enc``, ``sts_fec_mode_tx`` and
       ``txf_s_tready`` of ``cgf_csr``, ``itr_flip_map`` of ``cgf_buf``
     - 2,500 ps
     - 
     - 625 ps
   * - ``rxa_info_valid``, ``rxa_info_index``, ``rxa_info_sof`` and ``rxa_info_sync`` between
       the parts ``cgf_rxa_unpack`` and ``cgf_rxa_mode``
     - 250 ps
     - 2,875 ps
     - 250 ps to the output of the first part, 375 ps across the second to the unit pin

The paths across a unit each have a reason. ``s_axis_tready`` answers ``s_axis_tvalid`` and
``tx_line_req`` in the same cycle, as AXI4-Stream allows, and APB4 returns read data and the
response in the access cycle. ``s_axis_tready`` also reaches the transfer flop of ``cgf_csr``
as ``txf_s_tready``. ``txf_enc_clear`` carries the transmit jump of the regenerator,
which the framer decides from the readout frame start in its request cycle, so that the
encoder drops the cut block at the same edge. ``sts_fec_mode_tx`` follows the static control
``cfg_fec_follow`` into a status flop of ``cgf_csr``. The bounds mask of ``cgf_rvt`` sits
between the flip matrix of ``cgf_itr`` and the bitmap merge of ``cgf_buf``. Inside
``cgf_rxa`` the mode part tags the info words that the unpack part sends from its flops, with
no glue in between. The output ``rxa_skid_overrun`` of ``cgf_rxa_unpack`` feeds only a bound
checker of the testbench and is a false path in that part's run. ``cfg_fec_bypass`` used to
cross ``cgf_rxa`` to the word tag at a block start, and it is now registered at the aligner
input instead.

A top synthesized around its units (``make synth``, ``make synth-regen``) has the unit pins
as ports, and each takes the budget of the unit pin seen from the other side: an output pin
of a unit arrives at the period less its output delay (625 ps, or 1,875 ps after a path
across the unit), and an input pin of a unit is needed at its input delay. So the glue
between two units is timed against the same 625 ps that the units leave for it.

The port budgets are measured from the clock at one of the unit's own flops
(``set_input_delay -reference_pin`` and ``set_output_delay -reference_pin`` on its clock
pin), not from the ideal edge, because the flops of the neighbouring unit hang on the same
balanced clock tree. Before the clock tree the reference flop sees the ideal edge, so the
budgets are the plain ones. After it they move with the insertion delay of the unit's own
tree, whatever its depth. For example the reduced ``cgf_buf`` reaches its flops about 1.0 ns
after the edge at the fast corner, and an input of that block can then change no earlier than
about 1.03 ns.

The reference is the clock pin of the flop whose pin name sorts first among the flops on
``clk``, macros left out, so every run of the same netlist picks the same one. A module
without such a flop stops ``read_sdc`` with an error rather than timing its ports against
the ideal clock. Synthesis takes only the clock period from the file (ORFS reads the
``clk_period`` line for ABC), and every stage from ``synth_odb`` on reads it in OpenROAD
with the netlist loaded and hands it on through ``write_sdc``, which names the chosen pin
(``buf_last_base_q[0]`` in the reduced ``cgf_buf``). ``syn/sta.tcl`` reads the same file
but skips its input delays, because OpenSTA 3.1 crashes in the next search after an input delay
with a reference pin is removed. It times the ports with a moved clock instead (see
"Results"), which is the same as the reference pin as long as the clocks are ideal, and it
checks that on one port.

The raw resets are the one remaining false path. ``rst_n`` and ``presetn`` of the two tops and
of ``cgf_csr`` are asserted asynchronously and released through ``cgf_rst_sync`` on ``clk``,
so these ports have no timing relation to the clock. Every other unit takes its ``rst_n`` from
the reset flop of ``cgf_csr_rst``, which asserts and releases it on a clock edge, and the
sequencer relies on every flop leaving reset in the same cycle. That port is timed like any
other input, and the recovery and removal checks of the asynchronous clears against it are
part of the layout figures (``syn/pnr_corners.tcl`` reports them at both corners). Before
placement ``syn/sta.tcl`` turns the recovery and removal checks off, because the reset net is
not buffered yet and its checks mean nothing.

RAM mapping
-----------

For synthesis the behavioral wrappers in ``rtl/lib`` are replaced by the variants in
``rtl/lib/asap7``, which have the same module names, parameters and ports. An array of
4,096 bits or less stays in flops. A larger one is tiled from a single macro shape by
depth and width. The shape is the one that needs the fewest macros, and among those the one
with the least area. The one-port wrapper uses the fakeram7 macros and the 1R1W wrapper the
fakeregfile macros with the write mask tied high. When an array is deeper than the macro,
the high address bits select a row of macros and a registered copy of them selects the read
data, so the data of the last read holds until the next read as in the behavioral model.

.. list-table:: Arrays in the current RTL
   :header-rows: 1
   :widths: 30 12 16 24 18

   * - Instance
     - Wrapper
     - Array
     - Macro
     - Macros
   * - ``cgf_enc`` parity ring
     - 1R1W
     - 256 x 512
     - fakeregfile_128x64
     - 16
   * - ``cgf_buf_pace`` ring
     - 1R1W
     - 128 x 64
     - fakeregfile_128x64
     - 1
   * - ``cgf_buf_delay``, three banks
     - one-port
     - 2,048 x 542
     - fakeram7_2048x39
     - 3 x 14
   * - ``cgf_buf_bitmap``, three bitmaps of 32 banks
     - one-port
     - 32 x 1,024
     - fakeram7_64x256
     - 96 x 4
   * - ``cgf_buf_rs`` RS records
     - 1R1W
     - 105 x 2,097
     - fakeregfile_128x64
     - 33

Note that the bitmap banks use only half of each fakeram7_64x256, because a bank has to
deliver a whole 1,024-bit tile per access.

The delay ring banks use the whole depth of their fakeram7_2048x39 columns, although a block
has only 1,912 info words. The deeper banks cost no macro, and they leave 144 words between
the longest trail that the line can produce with a frame slip in every frame and the two banks
at which the write would reach the read's bank (see the specification, "Receive path and
latency"). The size is ``CGF_RING_BANK_WORDS`` in ``rtl/include/cgf_ring.vh``. The bank offset
and the run-start tags of ``cgf_buf`` and ``cgf_buf_readout`` keep the 11 bits of
``CGF_IWW``, so a bank cannot grow beyond 2,048 words without widening them.

The macro models in ``rtl/lib/asap7/models`` are behavioral and are meant for gate-level
simulation of a netlist. A fakeram7 model writes when ``ce_in`` and ``we_in`` are high,
reads when ``ce_in`` is high and ``we_in`` low, and holds ``rd_out`` otherwise, including
during a write. A fakeregfile model reads the old data when a read and a write meet on one
address. The platform's own Verilog files for these macros do not match their Liberty views
(one of them has a single port and ORs the write data into the array), so they are not
used.

Results
-------

The figures below are from the synthesized netlist before placement, with ideal clocks and
no wire load. Cells count every leaf instance including macros. Levels count the cells on
the path after the launching flop or input port. Each row was measured with
``make synth-<unit>``, and its last column gives the commit that the run was made on.
Commits af7a27c, d90c718 and cd5a0f5 have the same RTL, SDC and synthesis scripts and differ
only in the gate-level test files. A row marked "earlier" was not run again on the current
RTL. ``make synth-rs`` was started on cd5a0f5 and stopped after 44 minutes, to leave the
machine to ``cgf_txf`` and the tops after the encoder change, so its row stays as it was. The
RTL of ``cgf_rvt`` has not changed since its run, and that of ``cgf_rs`` and
``cgf_itr`` only in comments and the layout of constant tables. ``cgf_enc`` has changed in its
restart, which is now a synchronous clear from the framer (45c571f); ``make synth-enc`` was run
again on 4784fde, after that change. ``make synth-buf`` was run on e1cead7, whose RTL is that of
this tree.

``syn/sta.tcl`` times a netlist in three searches. The first takes the paths launched by
flops and macros, the second the paths from the input ports, and the third the paths
between flops and macros alone, with the output budgets moved out of the way. The worse of
the first two is the WNS in the tables, and the third gives the flop-to-flop column, whose
paths may also start or end at a macro.

The ports are timed on their own because of the way OpenSTA handles input delays. Every port
with an input delay gets a search tag of its own, and the search time grows with the square
of the port count. On a test netlist of 10,000 cells one search took 7 s with 5,000 delayed
ports and 41 s with 10,000. Our wide units have tens of thousands of input bits (16,943 in
``cgf_rvt``), and a top with its units cut out has over 100,000, which is why the static
timing of ``make synth`` and ``make synth-itr-own`` never finished with the earlier script.
The script now skips the input delays of the SDC when it reads it. In the port search the
ports launch at the clock edge from OpenSTA's default input arrival
(``sta_input_port_default_clock``), which is a single tag for all of them, and the capture
clock gets a source latency of minus the input budget instead: minus the maximum delay early,
which the setup checks use, and -25 ps late, which the hold checks use. The slack is the same
as long as the clocks are ideal, as they are before placement. The ports are timed in groups
of equal maximum input delay, one search each.
As a check, the script gives the start port of the worst port path its real input delays
back, times that port alone and stops with an error if its setup or hold slack differs. The
path reports in ``sta.log`` show the moved capture edge, and ``timing.txt`` has the budget
added back into the arrival. On a test netlist with 2,000 ports the old and the new script
gave the same setup, hold and flop-to-flop figures. ``make sta-rvt`` now takes 3 minutes
(296,187 cells), and a run that goes beyond ``STA_TIMEOUT`` (2 hours) fails.

.. list-table:: Unit results at 3,125 ps, setup at the slow corner
   :header-rows: 1
   :widths: 8 8 7 6 8 37 7 9 10

   * - Unit
     - Cells
     - Flops
     - Macros
     - WNS (ps)
     - Worst path
     - Levels
     - Flop to flop WNS (ps)
     - Tree
   * - ``cgf_enc``
     - 441,416
     - 67,288
     - 16
     - +1,905
     - The port ``txf_info_start`` to the column remainder ``enc_col_q`` (hold 0.0 ps, ``txf_par_index`` into a parity ring macro address)
     - 14
     - +2,017 (23 levels)
     - 4784fde
   * - ``cgf_txf``
     - 33,638
     - 5,985
     - 0
     - +1,326
     - ``s_axis_tvalid`` to ``s_axis_tready``
     - 11
     - +2,196 (15 levels)
     - 85e9515
   * - ``cgf_rxa``
     - 54,643
     - 6,155
     - 0
     - +1,843
     - ``cfg_fec_bypass`` to the port ``rxa_info_bypass``, port to port
     - 1
     - +1,904 (26 levels)
     - af7a27c
   * - ``cgf_syn``
     - 357,802
     - 68,004
     - 0
     - +1,983
     - ``rxa_info_index`` to the info row ``syn_info_row_q``
     - 11
     - +2,135 (19 levels)
     - d90c718
   * - ``cgf_bch``
     - 327,695
     - 8,424
     - 0
     - +1,946
     - ``bch_in_syn`` to ``bch_n_s1`` in a solver lane
     - 11
     - +2,446 (12 levels)
     - d90c718
   * - ``cgf_buf``
     - 977,226
     - 71,302
     - 508
     - +225
     - The port ``itr_flip_map`` to a bitmap mask flop ``buf_flp_mask_q``
     - 13
     - +1,015 (``buf_rs_rec_frow_r1`` to a fresh mark ``buf_rs_fresh_q``, 14 levels)
     - e1cead7
   * - ``cgf_itr`` own logic (``make synth-itr-own``)
     - 279,612
     - 10,132
     - 0
     - +1,533
     - ``buf_rd_slot`` to the pin ``itr_clr_valid_s14`` of ``u_state``, port to port
     - 9
     - +2,452 (11 levels)
     - 2f5af1d (earlier)
   * - ``cgf_itr_state``
     - 663,823
     - 65,622
     - 0
     - +1,750
     - ``syn_cpar_group`` to the syndrome store ``itr_sc_q``
     - 16
     - +2,412 (14 levels)
     - 8084fb6 (earlier)
   * - ``cgf_itr_flip``
     - 594,623
     - 47,106
     - 0
     - +2,041
     - ``itr_ev_pos_s14`` to the flip map ``itr_flip_map``
     - 11
     - +2,578 (12 levels)
     - 8084fb6 (earlier)
   * - ``cgf_rvt``
     - 296,187
     - 19,594
     - 9
     - +1,361
     - ``itr_flip_group`` to the bounded flip map ``rvt_flip_map``, port to port
     - 12
     - +2,309 (13 levels)
     - 8084fb6 (earlier)
   * - ``cgf_rs``
     - 391,957
     - 32,058
     - 0
     - +874
     - ``txf_info_index`` to the encoder data ``rs_enc_data`` in ``cgf_rs_enc``
     - 30
     - +1,487 (28 levels)
     - c2391d4 (earlier)
   * - ``cgf_pm``
     - 30,892
     - 5,118
     - 0
     - +1,179
     - The SD threshold ``csr_pm_sd_thr`` to the SD block count ``pm_sd_blk_b``
     - 26
     - +1,685 (29 levels)
     - af7a27c
   * - ``cgf_csr``
     - 7,737
     - 1,373
     - 0
     - -698
     - ``u_both_sync`` output flop to the port ``csr_both_rst_n``
     - 1
     - +2,515 (9 levels)
     - af7a27c
   * - ``cgf_regen_link``
     - 3,735
     - 1,488
     - 1
     - +2,183
     - ``core_info_index`` to the frame tag queue ``rgn_tag_q``
     - 8
     - +2,671 (6 levels)
     - cd5a0f5

The ``cgf_regen_link`` row (``make synth-regen_link``) is from the current RTL and SDC. Its
pace ring is one fakeregfile_128x64, and its tightest hold check at the fast corner is +1.3 ps,
from the pack flop ``buf_pace_pack_q`` straight into ``wdata_in`` of the macro, whose hold
time is 50 ps. ``cgf_buf`` has the same path in its own pace ring. With the earlier SDC the
tightest check was ``core_rx_valid`` from the port into the same pin, at exactly 0 ps, and the
250 ps minimum input delay of the SDC of that run took it out of the way. The routed
``cgf_regen_link`` meets hold on the pack flop path with +6.2 ps (see "Layout").

The ``cgf_pm`` row is from the current RTL, with the RS counting of ``cgf_pm_rs``. Its worst
flop-to-flop path runs from ``pm_blk_valid_q`` to the interval bit count ``pm_close_bits_q``,
and its tightest hold check at the fast corner is +30.8 ps (``pm_done_s`` into
``pm_blk_valid_q``). The ``cgf_rvt`` row is from the current RTL, dead-pattern flag included. It
has grown by about 55,000 cells and 9,250 flops since the earlier run (241,052 cells and
10,342 flops).
Its worst path is still the bounded flip map, now 12 levels from ``itr_flip_group`` straight
to the output port ``rvt_flip_map``, and its worst flop-to-flop path runs from the read port
of a record macro (``u_records``) to the lookup word ``rvt_lut_word_l1`` in
``u_mark_lookup``. Its tightest hold check at the fast corner is -2.3 ps, from
``rvt_ent_row_r1`` straight into the write data of a record macro. The ``cgf_rs`` row is from the current RTL
(41 minutes and 4.2 GB for synthesis). The earlier RTL left only 533 ps on
a 35-level path from the port ``txf_info_index`` through the frame row window decode (about
13 levels) and the XOR chain of the remainder step (about 20 levels) into ``rs_enc_data``.
The encoder now registers the window flags of the next word, decoded from the index of the
word before, and only a frame start check on the index stays in front of the remainder step
(see the specification, "RS encoder and decoder"). The worst path still starts at
``txf_info_index`` and ends in ``rs_enc_data``, but with 30 levels and +874 ps, so more than
the roughly 600 ps we keep for wires is left. The worst flop-to-flop path runs from the
registered flag ``enc_pred_high`` through the remainder step into ``rs_enc_data``. The
earlier worst flop-to-flop path ran 35 levels from the Chien search counter ``dec_chien_cnt``
to ``ch_zeros`` in a Chien way at +1,322 ps. The ways now take their step flag and the Forney
entry as a one-hot (``rs_forney_hot``) straight from flops that ``cgf_rs_dec`` loads from the
counter's next value. A separate search into the ``ch_zeros`` flops of the same netlist gives
30 levels from ``dec_forney_hot`` at +1,525 ps, nine of them the buffer tree of that one flop,
which feeds all 16 ways. The change cost 823 cells and 15 flops.
The tightest hold check at the fast corner is +35.9 ps, a flop of ``cgf_rs_syn`` that feeds
itself. The ``cgf_csr`` row is from the current RTL. Its one failing path is the
both-resets net, which leaves the unit through ``csr_both_rst_n`` and drives the reset pins of
every mode flop. With no buffering before placement the flop sees that whole load, and the
output port check fails. The same load first slowed the reset chain inside ``cgf_csr_rst``,
whose reset stage also fed the next stage (-704 ps from flop to flop). The two reset outputs
now come from flops of their own that no data path reads. They hold the inverted level,
because synthesis merged an identical copy back into the chain. Layout buffers the reset trees,
and only a layout run can confirm the port path.

In the first ``cgf_buf`` run one OR3 cell drove ``ce_in`` of all 128 macros of a bitmap
(640 fF), and the path from ``buf_ro_col0_s4`` failed by 1,793 ps. Synthesis does not
buffer nets into macro pins, and a buffered tree over 128 macros spread across the die
would still be slow, so we now register the port controls next to each bank. A bitmap bank
(``cgf_buf_bank``) takes its enable, write enable, address and clear flag from its own flops,
one cycle after the bitmap schedule, and each flop drives only the four macros of its bank.
The schedule runs one cycle earlier for flip updates, which leave ``cgf_buf_flips``
unregistered, so the macro accesses fall in the same cycles as before. The three delay
banks register their controls and the write entry in the same way. This adds two cycles to
the read pipeline, and they are taken out of the pacing delay, so ``buf_out_valid`` still
follows ``rxa_first`` by exactly ``CGF_D_RX`` - ``CGF_RXA_LAT`` cycles.

``make synth-buf`` on the RTL before the RS record store of the next section gave 970,840
cells, 68,882 flops and 508 macros (384 fakeram7_64x256, 42 fakeram7_2048x39, 50
fakeregfile_128x64 and 32 fakeregfile_64x64). Its worst path left only 658 ps. The logic of the path, from the RS frame row
``buf_rs_frow_s4`` through the row compare of ``cgf_buf_rs``, takes 1,025 ps in 20 levels,
and then one INVx1 drives 35 macro pins (166 fF) and alone takes 1,078 ps. Synthesis does not
buffer nets into macro pins, as with the bitmap enables above. Layout buffers this net, and
if it does not come out with enough slack, the control should get a flop next to its macros
as the bitmap banks have. The worst port path runs from ``rxa_par_index`` to the write address
of a parity store macro (one level, +1,425 ps) and its tightest hold check is the pace ring
write data at +1.3 ps, the same path as in ``cgf_regen_link``. ``rxa_first`` into the pace
ring, which sat at 0 ps with the earlier 50 ps minimum input delay, is no longer the
tightest check.

``cgf_buf_bank`` carries ``keep_hierarchy``. The 32 bank controls of a bitmap are logically
equal, and without the module boundary synthesis merges their flops back into one. The
worst flop-to-flop path of ``cgf_buf`` is now the readout fetch decision into the enable
flop of a bank, which has 2,123 ps of slack before placement.

Hold is met at the fast corner with ideal clocks in every unit but ``cgf_rvt``, which misses
it by 2.3 ps on the write data of a record macro. With the minimum input delay of 250 ps of
the SDC these rows were measured with, the port paths into macros were not the tightest. In ``cgf_enc`` the read
address of the parity ring, which comes straight from the ``txf_par_index`` port, sat at 0 ps
with the earlier 50 ps, and the tightest check is now +29.8 ps on the ring write data
(``pack_wdata_q`` into a macro). ``cgf_enc``'s worst path is a flop-to-flop path in the row
encoder (its port path from ``txf_info_start`` to ``enc_col_q`` has +2,026 ps).

The ``cgf_rxa``, ``cgf_syn``, ``cgf_bch``, ``cgf_pm``, ``cgf_csr`` and ``cgf_regen_link``
rows were run again on the current RTL and SDC and gave the same cell, flop and macro counts,
worst paths and slacks as the runs before them. Their tightest hold checks are +30.8 ps, and
+1.3 ps in ``cgf_regen_link``. On the shared machine ``make synth-bch`` took 48 minutes at a
peak of 1.7 GB and ``make synth-syn`` 36 minutes at 1.8 GB, timing included.

Apart from ``cgf_rs`` (+874 ps) and the reset port of ``cgf_csr``, every unit meets timing
with more than 1.1 ns of slack before placement. The wide units will
lose a good part of that to wires and to buffering of their high-fanout enables, and only a
layout run can tell how much. For example, one enable in ``cgf_enc_col``
(``enc_valid_s3``) loads all 29,790 column remainder flops.

The scrambler of ``cgf_txf`` and the descrambler of ``cgf_rxa`` take their keystream from one
combinational module, ``cgf_scr_key`` in ``rtl/scr``. From the 16-bit state at the start of a
line word it gives the 512 key bits of the word and the state at the next word. Both come from
matrices worked out at elaboration, so a key bit is the XOR of at most 13 state bits and a next
state bit of at most 11. Frame word 0 gets a constant key and end state. Each unit keeps its own
state flop and pipeline stage around the module. The ``cgf_txf`` and ``cgf_rxa`` rows were taken
before the keystream moved to the G.709 taps, when those counts were 14 and 12, and have not been
run again. The ``cgf_txf`` row is from the RTL with the shared module and the encoder clear
(``txf_enc_clear``). It lost 576 cells against
the run before the clear (34,214 cells, +1,386 ps from ``s_axis_tuser``), and its worst path
is now the port path from ``s_axis_tvalid`` to ``s_axis_tready``. Its worst flop-to-flop path
is the carry of the injected error count ``sts_inj_count`` in ``cgf_txf_inj``, and its
tightest hold check at the fast corner is +30.8 ps (``inj_valid_s5`` into
``txf_valid_out_q``). The ``cgf_rxa`` row is from the same
RTL. Its worst path is the bypass flag, which goes from the input port through one
gate to the output port, and its worst flop-to-flop path runs from the FAS shift
``rxa_shift_s3`` to the wrong-bit count ``rxa_fas_wrong_s2`` of the frame aligner. Its tightest
hold check is +30.8 ps.

Tops
----

The whole flat design comes to about 4.5 million cells, and it is not synthesized on these
machines. A Yosys run of ``cgf_itr`` alone, at about 1.5 million cells, needs over 4 GB and
was stopped by the out-of-memory killer while other builds shared the machine. ``make synth``
and ``make synth-regen`` therefore synthesize the terminal and regenerator tops with every
unit kept as a black box (``SYNTH_BLACKBOXES``): ``cgf_enc``, ``cgf_txf``, ``cgf_rxa``,
``cgf_syn``, ``cgf_bch``, ``cgf_itr``, ``cgf_buf``, ``cgf_rvt``, ``cgf_rs``, ``cgf_pm`` and
``cgf_csr``. What is left is the glue in ``cgf_core`` and the tops, the loopback path
(``cgf_csr_loop``) and, in the regenerator, ``cgf_regen_link``.

Right after elaboration ``syn/cut_units.tcl`` flattens the top and turns every pin of a black
box into a port of the top (Yosys ``expose -evert``). A unit output becomes an input port
and a unit input an output port. Each such port takes the budget of the unit pin seen from
the other side (see "Constraints"), so a path through glue from one unit to the next is timed
against the 625 ps that the units leave for it. Clock pins of the units are not made
ports, because the clock would then be timed as data on its way out.

``make synth`` maps the terminal top to 119,055 cells, with 1,095 flops and 36
fakeregfile_128x64 macros (the loopback store). Of these cells about 109,000 are BUFx2 cells
that Yosys puts on the wires that run straight from one unit to the next, because each such
wire now joins an input port to an output port. That leaves about 10,000 cells of real glue.
The netlist has 106,492 data input and 109,141 output port bits, and with the port search of
``syn/sta.tcl`` it times in about a minute. ``make synth-regen`` maps the regenerator top to
111,851 cells, with 1,488 flops and the one pace ring macro of ``cgf_regen_link``, which is
synthesized with the top rather than cut out. Both tops were run with the current
``syn/sta.tcl`` on d90c718 and again on 85e9515, after the encoder clear. The clear takes the
place of the encoder reset at the unit pins, which adds one cell to each top, and the slacks
and worst paths did not move. Each run took two to three minutes at a peak of 1.2 GB.

.. list-table:: Tops with their units as black boxes, 3,125 ps, slow corner setup and fast corner hold
   :header-rows: 1

   * - Top
     - WNS (ps)
     - Worst path
     - Flop to flop WNS (ps)
     - Hold WNS (ps)
     - Tree
   * - ``cgf_term_top`` (``make synth``)
     - +1,417
     - The loopback write pointer ``loop_wr_ptr_q`` of ``cgf_csr_loop`` into itself, 3 levels,
       slow because the pointer also addresses all 36 macros
     - +1,417
     - +45.4
     - 85e9515
   * - ``cgf_regen_top`` (``make synth-regen``)
     - +1,833
     - ``csr_dp_run`` of ``cgf_csr`` to ``rx_line_valid`` of ``cgf_rxa``, one gate between
       two unit pins
     - +2,678
     - +1.3
     - 85e9515

The worst port path of the terminal top runs from ``csr_loop_client`` of ``cgf_csr`` to
``s_axis_tvalid`` of ``cgf_txf`` through the client loopback select (7 levels, +1,602 ps).
The tightest hold check of the regenerator top is the pace ring write data of
``cgf_regen_link`` again, straight from a flop into the macro pin. Its layout run met hold
there with +6.2 ps (see below).

Layout
------

``make pnr-<unit>`` runs the stock ORFS flow to a routed block (``finish``) from
``syn/config.mk`` and ``syn/cgf.sdc``, with 40% core utilization and a placement density of
0.6. Timing repair works on both corners together, and every port keeps its separate
minimum and maximum delays. The reset trees are buffered here, so the recovery
and removal checks that ``syn/sta.tcl`` leaves out before placement are part of the layout
figures. After the final report ``syn/pnr_corners.tcl`` writes the worst slack, total
negative slack and worst path of setup and hold at each corner over every path group, the
worst recovery and removal slack of the asynchronous clears on their own, the number of
clear pins, and the power, and ``scripts/pnr_report.py`` collects these with the core area,
the utilization and the router's DRC count into ``build/synth/pnr-<unit>/pnr_summary.txt``.
The script fails when a report or a section is missing, and also when the block misses setup,
hold, recovery or removal at either corner or has a DRC violation. A block with no clear pin
(``cgf_rs_kes``, ``cgf_rs_chien``) has no recovery or removal check, and only then is "none"
accepted. Power is the vectorless estimate of OpenSTA at its default
activity.

Every net of a routed block is routed, because the flow stops otherwise. A unit passes when
``scripts/pnr_report.py`` accepts it: setup, hold, recovery and removal slack of at least 0 ps
at the slow (``WC``) and the fast (``BC``) corner and no router DRC violation.

Hold margin
~~~~~~~~~~~

The flow repairs hold twice before the router runs, after the clock tree with wires
estimated from placement and after global routing with wires estimated from the global
routes. The final report then times the routes that OpenRCX extracts, and in
``cgf_regen_link`` that moved the pace ring write data (``buf_pace_pack_q`` into the
``fakeregfile_128x64`` macro) by about 12 to 14 ps towards a violation. The check
stands at about +7 ps after the clock tree, so with the ORFS default of no margin the repair
left it alone, and the routed block missed hold at the fast corner by 5.1 ps (-222 ps in
all). ``syn/config.mk`` therefore
sets ``HOLD_SLACK_MARGIN`` to 20 ps for every unit, so both repair steps lift hold to +20 ps
and the extracted routes still leave a positive slack. The slack in the reports is measured
against 0 as before. The setting does not touch the clock or the port delays. In
``cgf_regen_link`` it cost 80 hold buffers after the clock tree and 18 after global routing.

Layouts with the split port budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below use the current ``syn/cgf.sdc``, with the port budgets that add up to the
period and the unit reset timed from the clock (see "Constraints"). They went up to four side
by side with three threads each, beside synthesis runs and test builds, on a machine with
23 GB and 8 cores at a load average of about 20. The setup and hold figures are the worst
over every check, and recovery and removal are also given on their own.

.. list-table:: Layouts with the current SDC
   :header-rows: 1
   :widths: 18 8 18 16 16 6 10

   * - Unit (command)
     - Cells
     - Setup WNS at WC (ps)
     - Hold WNS at BC (ps)
     - Recovery at WC, removal at BC (ps)
     - DRC
     - Tree
   * - ``cgf_csr`` (``make pnr-csr``)
     - 10,580
     - +1.5, ``paddr`` to ``prdata``
     - +24.7, the datapath reset flop to ``csr_dp_rst_n``
     - +2,361, +39.0
     - 0
     - b0cad8e
   * - ``cgf_regen_link`` (``make pnr-regen_link``)
     - 6,116
     - +473, ``rgn_mfas`` to its output
     - +3.5, ``buf_pace_pack_q`` into the pace ring write data
     - +1,680, +29.9
     - 0
     - f705aea
   * - ``cgf_rs_kes`` (``make pnr-rs_kes``)
     - 6,245
     - +407, ``rs_kes_lambda`` to its output
     - +35.9
     - no clears
     - 0
     - f705aea
   * - ``cgf_rs_chien`` (``make pnr-rs_chien``)
     - 8,460
     - +107, ``ch_count`` to the output ``rs_cw_zeros``
     - +30.9
     - no clears
     - 0
     - f705aea
   * - ``cgf_itr`` reduced (``make pnr-itr-small``)
     - 12,739
     - +374, ``itr_map_valid_s15`` to ``itr_flip_valid``
     - +20.8
     - +1,695, +21.7
     - 0
     - f705aea
   * - ``cgf_rxa_mode`` (``make pnr-rxa_mode``)
     - 1,249
     - +2.4, ``rxa_info_index`` to ``mode_tag_rs``
     - +21.2
     - +1,774, +22.5
     - 0
     - b0cad8e
   * - ``cgf_rvt`` reduced (``make pnr-rvt-small``)
     - 5,921
     - +468, ``rvt_blk_dead`` to its output
     - +22.3, ``itr_flip_map`` to ``rvt_flip_map``
     - +1,539, +29.0
     - 0
     - b0cad8e
   * - ``cgf_enc_row`` (``make pnr-enc_row``)
     - 13,860
     - +490, ``row_first_s7`` to its output
     - +27.0
     - +1,779, +30.0
     - 0
     - f705aea
   * - ``cgf_txf`` (``make pnr-txf``)
     - 37,759
     - +71.5, ``rst_n`` to ``s_axis_tready``
     - +22.2, flop to flop in the line word register
     - +1,570, +29.3
     - 0
     - 0470b6b with the G.709 taps

The ``cgf_csr`` run took ``txf_s_tready`` with the default input budget of 1,250 ps, which
f4ffdce relaxed to 2,500 ps, so it met a tighter constraint than the current one on that
input. ``cgf_txf`` took 100 minutes at a peak of 12.0 GB, and its worst setup path runs from ``rst_n`` to ``s_axis_tready``, because the framer gates the request with its reset (``txf_req``), which puts the reset input on the path across the unit. ``cgf_rxa_mode`` meets its 375 ps by 2.4 ps, and ``cgf_csr`` its 625 ps from ``paddr``
to ``prdata`` by 1.5 ps, so these two paths have no margin left.

Three routers of this tree were killed by the out-of-memory killer (``cgf_enc_row``,
``cgf_syn_cpar`` and ``cgf_syn_irow``). ``cgf_enc_row`` was run again from its global routes to
the end (the row above), and the second run of ``cgf_syn_cpar``, the run of
``cgf_rxa_fas`` and the run of ``cgf_rxa_unpack`` (757040d with the slot rule of 4c6b1a9)
were stopped in the router to leave memory to the others and to the CI run. After global
routing, with the wires estimated from the global routes, they stood at +414 ps and +23.9 ps
(``cgf_syn_cpar``, 14,718 cells), +97 ps and
+29.1 ps (``cgf_syn_irow``, 17,851), +359 ps and +31.0 ps (``cgf_rxa_fas``, 19,967) and
+104 ps and +27.4 ps (``cgf_rxa_unpack``, 34,547), setup and hold, which are estimates and not
routed results. The ``cgf_bch`` solver lane and ``cgf_pm`` were not run
again. Their routed figures below are from the earlier SDC.

Routed units
~~~~~~~~~~~~

The layout runs of this tree went one at a time with four threads (``PNR_THREADS=4``), and
with 10 GB (``SYNTH_PNR_MEM_KB=10000000``) for units under 20,000 cells, on a machine shared
with other builds (load average 13 to 29 on 8 cores). ``cgf_csr`` was routed again later
with the current SDC and hold margin, with three threads (``PNR_THREADS`` default) and a load
average of 13 to 19. Cells include tap, tie and repair cells but no fill.

Every unit in this table was laid out with the earlier SDC, which took the minimum input
delay of 250 ps from the ideal edge. With today's SDC a port path of a unit whose own tree is
shallower than 200 ps at the fast corner has less hold slack than these runs saw, so the
figures can move. Of these units only ``cgf_regen_link`` was started again
(``make pnr-regen_link`` on tree 680fbfc). After the clock tree its hold repair found 65
endpoints below the 20 ps margin and put in 80 buffers, as in the earlier run, and left
5,590 instances with +1,943 ps setup and +20.0 ps hold, the worst over both corners with
wires estimated from placement. The repair after global routing put in 18 buffers, again as
before, and left 5,608 instances with +1,927 ps setup and +20.0 ps hold. The run was in the
router when it was stopped, so the table keeps its earlier figures. The other units have not
been run again.

.. list-table:: Routed units
   :header-rows: 1
   :widths: 16 8 10 10 9 11 11 7 10 8

   * - Unit (command)
     - Cells
     - Macros
     - Core area (um2)
     - Utilization
     - Setup WNS, TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC
     - Power at WC, BC (mW)
     - Wall time (min)
   * - ``cgf_csr`` (``make pnr-csr``)
     - 10,515
     - 0
     - 2,668
     - 46.6%
     - +899, 0
     - +30.5
     - 0
     - 0.93, 1.48
     - 39
   * - ``cgf_regen_link`` (``make pnr-regen_link``)
     - 5,607
     - 1
     - 2,530
     - 46.1%
     - +2,128, 0
     - +6.2
     - 0
     - 3.12, 3.87
     - 28
   * - ``cgf_pm`` (``make pnr-pm``)
     - 40,055
     - 0
     - 11,752
     - 46.1%
     - +1,225, 0
     - +28.8
     - 0
     - 9.83, 16.10
     - 93
   * - ``cgf_txf`` (``make pnr-txf``)
     - 38,901
     - 0
     - 12,519
     - 43.7%
     - +1,267, 0
     - +19.2
     - 0
     - 14.0, 22.6
     - 94
   * - ``cgf_rvt`` reduced (``make pnr-rvt-small``)
     - 5,893
     - 0
     - 1,901
     - 42.7%
     - +1,819, 0
     - +29.7
     - 0
     - 0.93, 1.48
     - 15
   * - ``cgf_rs_kes`` (``make pnr-rs_kes``)
     - 6,246
     - 0
     - 1,920
     - 40.8%
     - +2,032, 0
     - +48.7
     - 0
     - 2.50, 4.20
     - 14
   * - ``cgf_rs_chien`` (``make pnr-rs_chien``)
     - 8,460
     - 0
     - 2,552
     - 41.4%
     - +1,128, 0
     - +50.7
     - 0
     - 6.12, 10.10
     - 26
   * - ``cgf_itr`` reduced (``make pnr-itr-small``)
     - 12,701
     - 0
     - 4,534
     - 42.6%
     - +1,634, 0
     - +28.8
     - 0
     - 3.11, 5.02
     - 44
   * - One ``cgf_bch`` solver lane (``make pnr-bch_solver``)
     - 19,775
     - 0
     - 7,330
     - 29.1%
     - +1,980, 0
     - +25.5
     - 0
     - 7.13, 11.40
     - 35 (router only)

The worst setup check of ``cgf_csr`` at the slow corner is the recovery check of the error
injection mask flops (``csr_inj_mask_q``) against the register-side reset, which comes from
the flop ``u_rst.rst_reg_out_q`` through the buffered reset tree. The worst hold check at the
fast corner is the removal check on the same flops, at +30.5 ps. The both-resets path that
failed by 698 ps before placement (``csr_both_rst_n``) is buffered by the placement repair and
no longer limits the unit. Setup at the fast corner is +1,404 ps and hold at the slow corner
+67.5 ps. The router needed six passes (2,124, 158, 96, 2, 2 and then 0 violations), with a
peak of 6.8 GB. An earlier run with the SDC of that time (50 ps minimum input delay) and no
hold margin gave +900 ps and +23.3 ps, and its routed netlist passed ``make gls-csr``.

In ``cgf_regen_link`` the worst setup path runs from the port ``core_info_sof`` into the
frame start queue (``rgn_tag_q``), and the worst hold check at the fast corner is still the
pace ring write data into the macro, now at +6.2 ps. Setup at the fast corner is +2,340 ps
and hold at the slow corner +72.5 ps. The router went from 919 violations after its first
pass to 40, 13 and 0, in 18 of the 28 minutes, with a peak of 3.0 GB. The routed netlist
passes ``make gls-regen_link``.

``cgf_pm`` grew from 30,892 cells after synthesis to 40,055, most of the growth being the
4,144 hold buffers that the repair after the clock tree put in. Before that repair 2,128
endpoints were below the 20 ps margin, the worst at -43.5 ps, nearly all of them in the
``u_rs.pm_rs_fields_s`` shift register and the flops behind the input ports. After global
routing the worst hold was +29.5 ps and no further repair was needed. The worst setup path
at the slow corner runs from ``pm_blk_decoded_q`` to ``pm_close_sf_q``, and the worst hold
check at the fast corner is flop to flop inside ``u_rs.pm_rs_fields_s``. Setup at the fast
corner is +1,957 ps and hold at the slow corner +61.6 ps. The router went from 5,737
violations to 450, 98, 3, 3 and 0 in 63 of the 93 minutes, with a peak of 11.3 GB, which
is above the 10 GB that suits the other units.

In ``cgf_txf`` both the worst setup and the worst hold check are the recovery and removal
checks of the mode flop ``mode_rs_q`` against the port ``mode_rst_n``, whose reset tree the
layout buffers. Hold at the fast corner ends at +19.2 ps, just under the 20 ps repair margin,
and setup at the fast corner is +1,597 ps and hold at the slow corner +52.7 ps. The router went
from 9,442 violations to 1,155, 704, 13 and 0, with a peak of 12.6 GB, and the run took 94
minutes with three threads on a shared machine.

The reduced ``cgf_rvt`` (``CGF_SMALL``) keeps its records in flops, because at that size
every record array is below the 4,096 bits from which the RAM wrappers use a macro. So its
layout says nothing about the -2.3 ps hold check on the record macro's write data at full
size. Its worst setup path is the bounded flip map, port to port, and its worst hold check
runs from ``rvt_rec_row_u2`` to ``rvt_undo_row``. Setup at the fast corner is +1,850 ps and
hold at the slow corner +65.2 ps. The router went from 1,237 violations to 116, 32 and 0.

The RS key equation solver (``cgf_rs_kes``, one of the solvers of ``cgf_rs``) needed no hold
buffers at all. Its worst setup path runs from the port ``rs_kes_load`` into ``kes_window``
and its worst hold check is flop to flop in ``kes_queue``. Setup at the fast corner is
+2,283 ps and hold at the slow corner +101.5 ps. The router went from 748 violations to 66,
18 and 0 in 9 of the 14 minutes, with a peak of 3.1 GB.

The RS Chien search (``cgf_rs_chien``) needed no hold buffers either. It was laid out again
after its Forney entry became the registered one-hot ``rs_forney_hot``, with two threads. Its
worst setup path runs from the port ``rs_forney_hot`` into ``ch_ones`` and its worst hold
check is a ``ch_fec`` flop feeding itself. Setup at the fast corner is +1,876 ps and hold at
the slow corner +102.9 ps. The router went from 2,039 violations to 295, 216, 2 and 0, with a
peak of 3.3 GB. The earlier layout, with the counter bits as the Forney entry, gave +973 ps
and +49.7 ps.

The reduced ``cgf_itr`` (``make pnr-itr-small``) needed no hold buffers either. Its worst
setup path runs from the port ``syn_hand_slot`` into ``u_state.itr_sr_pad``, and its worst
hold check at the fast corner is flop to flop in ``itr_undo_row_q``. Setup at the fast
corner is +2,121 ps and hold at the slow corner +61.9 ps. The router went from 3,879
violations to 595, 368, 5, 1 and 0, with a peak of 5.4 GB, and the run took 44 minutes with
three threads.

``make pnr-rxa`` (``cgf_rxa``, 54,643 cells after synthesis and no macro) did not come out of
the router. After global routing it had 56,868 cells and 1,662 hold buffers on a core of
16,965 um2 (41.6% utilization), with +998 ps setup and +21.3 ps hold, both the worst over
the two corners with wires estimated from the global routes. The router ran out of the
14 GB memory limit (``SYNTH_PNR_MEM_KB``) halfway through its first pass, with 3,124
violations and a peak of 13.7 GB with three threads, after 39 minutes in all. A second run
from the global routes with two threads (``PNR_THREADS=2``) stopped the same way at 60% of
the first pass, with 6,285 violations and a peak of 13.8 GB, so the memory does not come
from the router threads. The unit is laid out in parts instead (see "Units in parts").

Reduced buffer
~~~~~~~~~~~~~~

At the reduced size ``cgf_buf`` keeps its full-size frame side, so ``make pnr-buf-small`` lays
out 72,306 cells and 83 macros (42 fakeram7_2048x39 of the delay ring, 35 fakeregfile_128x64
and 6 fakeregfile_64x64). The die is 642 by 642 um, sized for 40% utilization from the
164,212 um2 of the synthesized design, of which the macros take 153,489 um2. Macro placement
packs the macros into a few arrays in which two neighbours are only their two 2 um halos
apart, so no standard cell can be placed inside an array. After detailed placement, with
ideal clocks, setup is -208 ps at the slow corner and hold +25 ps.

That setup path starts at ``u_rs.buf_rs_frow_s4[1]`` and ends at the read enable (``ren_in``)
of a record macro in ``u_rs.u_records``, through 16 gates and 29 repair buffers. The row
compare takes the first 1.55 ns, and the read enable then fans out to the 33 record macros
through a tree of 12 buffers that takes about 1.0 ns at the slow corner. This is the reduced
form of the net into 35 macro pins that ``make synth-buf`` reports. Placement repair does
buffer it, and the record row address (``u_rs.frow_last_s4``, 33 macro pins per bit) as well,
so that after placement no net but the clock drives eight or more macro pins. The record
read enable and address now come from flops in ``cgf_buf_rs`` (see "RS record store"). No
layout of that store has got past placement yet, so the figures in this section up to the
last paragraph are from the store before that change and from the earlier SDC.

The first run stopped in hold repair after the clock tree. The resizer reached its buffer
limit (RSZ-0060) after 25,975 hold buffers, with the worst hold still at -1,194 ps. The
clock tree step took 5.5 minutes of the 64-minute run. ``make cts-classes-buf-small`` repeats
that step on the saved placement with the commands of the ORFS ``cts.tcl`` up to the detailed
placement after the tree, without repair, and counts the checks below 0 by where they start
and end (``syn/cts_classes.tcl``). Its figures use wires estimated from placement.

.. list-table:: Reduced ``cgf_buf``, checks below 0 after the clock tree and before repair (endpoints, worst slack)
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Stock clock tree
     - Macro clocks in pairs
   * - Hold, input port to flop or macro, fast corner
     - 3,923, -922 ps
     - 3,923, -947 ps
   * - Hold, input port to flop or macro, slow corner
     - 3,923, -1,360 ps
     - 3,923, -1,363 ps
   * - Hold, flop to macro, fast corner
     - 464, -1,415 ps
     - 151, -516 ps
   * - Hold, flop to macro, slow corner
     - 270, -1,508 ps
     - 103, -412 ps
   * - Hold, flop to flop, fast corner
     - 152, -243 ps
     - 152, -243 ps
   * - Setup, macro to flop, slow corner
     - 39, -1,348 ps
     - none
   * - Setup, flop to macro, slow corner
     - 29, -262 ps
     - 40, -301 ps
   * - Hold TNS at the fast corner
     - -2,482 ns
     - -2,245 ns

Two things went wrong in the first run. TritonCTS gives the macro clock pins a tree of their
own, and by default it clustered them in fours over up to 333 um. It placed the leaf and
long-wire buffers of that tree in the halos, and the detailed placement that follows moved
them out of the arrays by up to 273 um. One delay macro then saw its clock 3.7 ns after the
edge at the slow corner, where the flops see it at about 1.4 ns. That caused both the
-1,508 ps hold on the write data (``wd_in``) and the -1,348 ps setup from the read data into
``buf_dly_rd_data_q``. The latency balancer of TritonCTS put three delay buffers at the root
of the macro tree, which is about right on average. The fakeram LIB files give no insertion
delay for the macro clock pins, so there was nothing else for it to balance against.

The second cause is the input ports, and they are what used up the buffer limit. The
register tree is 16 buffers deep and reaches the flops at about 1.0 ns at the fast corner
and 1.4 ns at the slow corner. Nearly half of that is the route from the ``clk`` pin, which
pin placement put near the lower left corner, to the root in the middle. The SDC takes 200 ps
for the launching tree, so every input path loses the difference, and the 2,854 macro pins
and 1,069 flops behind input ports miss hold by up to 0.92 ns at the fast corner and 1.36 ns
at the slow corner. The 25,975 hold buffers of the first run removed about half of the
negative hold slack.

For the second run ``syn/config.mk`` clusters the macro clock pins of ``cgf_buf`` in pairs
within 60 um (``CTS_ARGS``). As the table shows, that takes the macro paths from -1.5 ns to
about -0.5 ns and leaves the input ports where they were. Several other settings were tried on
the saved placement and not taken:

* A buffer distance of 100 or 150 um (``CTS_BUF_DISTANCE``) made the register tree 8 or 6
  buffers deep, but the input ports still missed hold by 1.32 ns at the slow corner, and the
  flop-to-flop hold checks below 0 at the fast corner went from 152 to 394 and 817.
* Larger register clusters (50 sinks within 100 um) made the register tree 13 buffers deep,
  with the input ports still at -1.38 ns at the slow corner and 1,184 flop-to-flop hold
  checks below 0 at the fast corner.
* One macro per cluster (``-macro_clustering_size 1``) crashed TritonCTS.
* ``-balance_levels`` is obsolete in this OpenROAD (CTS-0132) and changes nothing.

No clock tree setting closes the input ports at this block size, because the insertion delay
of the block's own tree is far above the 200 ps that the SDC takes for the launching tree.
As a trial of the constraint alone, ``CTS_CLASSES_INPUT_REF`` measures the input delays of
``make cts-classes-buf-small`` from the clock at one of the unit's own flops
(``set_input_delay -reference_pin``, 50 ps minimum and 625 ps maximum). With the macro clocks
in pairs, 170 input checks then stay below 0 at the fast corner (worst -162 ps), no setup
check is added, and the hold TNS at the fast corner falls from -2,245 ns to -73 ns. That is
the model that ``syn/cgf.sdc`` now applies to every unit.

The second run used the pair clustering and resumed from the saved placement of the first,
and it stopped the same way after 3.5 minutes. The macro tree came out 10 to 11 buffers deep
beside the 15 to 16 of the register tree, with one delay buffer at its root. Setup after the
tree was -301 ps on the read enable of a record macro (45 endpoints), and setup repair
brought it to +1.6 ps. Hold repair started from 4,632 endpoints below the margin, the worst
at -1,363 ps from the port ``rs_rec_corr_cws[4]`` into ``u_rs.buf_rs_add_corr_q[4]``. It
reached the buffer limit after 25,986 buffers with the worst at -952 ps, on the write data
of a record macro (``wdata_in[22]`` of ``u_rs.u_records`` column 8) from the port
``rs_rec_ent_value[534]``. These are the best figures of the reduced ``cgf_buf`` so far. A
wider macro halo for ``cgf_buf`` would also give the macro clock buffers room next to their
macros, which the pair clustering alone cannot.

A third run, the first with the record read port on flops and with the port delays taken
from the unit's own tree, was started on tree b209dc8 with three threads. Synthesis gave
74,539 instances, 83 of them macros, and every port delay of ``1_synth.sdc`` names the clock
pin of ``buf_last_base_q[0]``. On a machine with a load average of 17 to 25 on 8 cores,
macro placement took 14.5 minutes and the global placement without pins 18.7 minutes. The
timing-driven global placement then went through four routability passes with the worst
routing congestion stuck at about 1.04, and after 76 minutes in all the run was still in
that step. We stopped it there and gave the machine to the parts of ``cgf_rxa`` and
``cgf_syn`` instead. So ``make pnr-buf-small`` has no figures with today's SDC, and whether its hold repair after
the clock tree now closes is still open.

The two parts of ``cgf_buf`` that carry each word's mode and bypass were run on their own at
full size on e1cead7. ``make pnr-buf_rs`` (52,671 cells and the 33 record macros) placed, built
its clock tree and met timing after global routing at both corners: +216.3 ps setup at the slow
corner, +20.0 ps hold and +35.1 ps removal (``rst_n``) at the fast one, after 34 hold buffers,
70,268 instances in all. The detailed router then ran out of memory twice: at the 14 GB limit of
``SYNTH_PNR_MEM_KB`` with four threads (13.7 GB peak, 8.5 minutes in), and with the limit
raised to 20 GB and two threads, where it held 16.0 GB at 20% of its first pass and was
stopped. The record read port on flops is therefore placed and globally routed but not
routed. ``make pnr-buf_delay`` (5,433 cells and the 42 macros of the delay ring) stopped
twice in the hold repair after the clock tree, out of hold buffers (RSZ-0060). With the stock
clock tree the leaves of the macro clock pins came so late that hold into a macro write enable
stood at -3,810 ps, and with the macro clock pins clustered in pairs within 60 um, as for the
whole buffer (``syn/config.mk``), at -927 ps into a macro's write data. Its netlist of
``make synth-buf_delay`` meets hold (+4.4 ps) and shows -1,009 ps setup only on the path from
``buf_dly_wr_index`` to ``buf_dly_wr_base``, which crosses the part within the cycle and is
timed here against the full budgets of a unit on both sides. Neither part is in ``make pnr``.

Solver lane
~~~~~~~~~~~

An earlier run of one ``cgf_bch`` solver lane (``make pnr-bch_solver``) did not come out of
the router. The figures below are the ORFS metrics of each stage
(``logs/asap7/cgf_bch_solver/base/*.json``), where slack is the worst over both corners,
with wires estimated from placement and then from global routing.

.. list-table:: ``cgf_bch_solver``, one solver lane, through the layout stages (``make pnr-bch_solver``)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Stage
     - Instances
     - Utilization
     - Setup WNS (ps)
     - Hold WNS (ps)
   * - Placement with repair
     - 19,269
     - 38.1%
     - +1,828
     - +31
   * - Clock tree, 76 hold buffers
     - 19,403
     - 38.5%
     - +1,938
     - +1.4
   * - Global routing with repair
     - 19,403
     - 38.5%
     - +1,913
     - +11.5

The lane has no macro, its core is 5,485 um2, and the ORFS power estimate after global
routing is 11.7 mW. Its worst setup path runs from ``sol_in_syn`` into ``bch_p_s1`` and its
worst hold path from ``sol_in_len`` into ``bch_len_s1``, both from ports. The router left
10,676 violations after its first pass and 2,486 after the second, and the run was stopped
in the third pass. For the next run ``syn/config.mk`` gives the lane alone a core
utilization of 30% and a placement density of 0.4, so that its cells are spread evenly over
a larger core. The run with that setting got further: 19,775 instances after global routing
with +1,979 ps setup and +23.5 ps hold, and 8,479 router violations after the first pass and
1,681 after the second, against 10,676 and 2,486 before. That run was stopped in the
router's third pass, and it was then resumed from its global routes (``make pnr-bch_solver``
with the earlier stages up to date). The router went from 8,479 violations to 1,681, 1,308,
23, 5, 2, 1, 1 and 0 in 33 minutes with three threads and a peak of 7.8 GB, and the lane
passes (see the table of routed units). Its worst setup path runs from the port
``sol_in_syn`` into ``bch_d_s1`` and its worst hold check at the fast corner is
``bch_valid_s5`` into ``bch_valid_s6``. Setup at the fast corner is +2,287 ps and hold at the
slow corner +59.7 ps.

Units in parts
~~~~~~~~~~~~~~

A unit above about 45,000 cells does not get through the router within the 14 GB of the
layout slot, as ``cgf_rxa`` showed. So ``cgf_rxa``, ``cgf_syn`` and ``cgf_enc`` are laid out
module by module where a module is small enough, from the same ``syn/config.mk`` and
``syn/cgf.sdc`` (``make pnr-<module>``). Every module has flops of its own, so its ports are
timed against its own clock tree like those of a unit. A path that crosses from one part
into the next is timed only against the 625 ps budget at the module pins, as in the
synthesis of ``cgf_itr`` in parts. The cells below are from ``make synth-<module>``.

.. list-table:: Parts of ``cgf_rxa``, ``cgf_syn`` and ``cgf_enc`` after synthesis
   :header-rows: 1
   :widths: 24 12 10 54

   * - Module
     - Cells
     - Flops
     - Layout
   * - ``cgf_rxa_fas``, FAS search and barrel shift
     - 19,212
     - 3,636
     - ``make pnr-rxa_fas``
   * - ``cgf_rxa_unpack``, with the descrambler ``cgf_rxa_scr``
     - 35,431
     - 2,437
     - ``make pnr-rxa_unpack``
   * - ``cgf_rxa_mode``
     - 1,067
     - 85
     - ``make pnr-rxa_mode``
   * - ``cgf_syn_par``, parity stream
     - 43,165
     - 4,733
     - ``make pnr-syn_par``
   * - ``cgf_syn_cpar``, column parity updates
     - 14,798
     - 2,062
     - ``make pnr-syn_cpar``
   * - ``cgf_syn_irow``, row contributions of an info word
     - 18,195
     - 144
     - ``make pnr-syn_irow``
   * - ``cgf_syn_rows``, row syndromes
     - 172,467
     - 29,610
     - Not laid out, four times the size that fits
   * - ``cgf_syn_col``, partial column syndromes
     - 114,889
     - 30,305
     - Not laid out, more than twice the size that fits
   * - ``cgf_syn`` own logic, its modules as black boxes
     - 1,520
     - 1,158
     - Not laid out, because it is not a module of its own and the black boxes have no
       layout views
   * - ``cgf_enc_row``, row parity
     - 13,371
     - 1,296
     - ``make pnr-enc_row``
   * - ``cgf_enc_col``, column parity and its shadow copy
     - 374,828
     - 64,378
     - Not laid out, eight times the size that fits

The parts were laid out on tree 680fbfc with three threads each, at most two at a time and
only when both were below 15,000 cells, on a machine with a load average of 17 to 25 on
8 cores.

.. list-table:: Routed parts
   :header-rows: 1
   :widths: 22 8 10 9 12 10 6 10 8

   * - Part (command)
     - Cells
     - Core area (um2)
     - Utilization
     - Setup WNS, TNS at WC (ps)
     - Hold WNS at BC (ps)
     - DRC
     - Power at WC, BC (mW)
     - Wall time (min)
   * - ``cgf_rxa_mode`` (``make pnr-rxa_mode``)
     - 1,188
     - 350
     - 41.3%
     - +1,362, 0
     - +36.2
     - 0
     - 0.058, 0.089
     - 31

In ``cgf_rxa_mode`` both the worst setup and the worst hold check are the recovery and
removal checks of the mode flops against the port ``mode_rst_n``, as in ``cgf_txf``. No hold
buffer was needed after the clock tree or after global routing. Setup at the fast corner is
+1,638 ps and hold at the slow corner +24.2 ps. The router went from 211 violations to 10, 5
and 0, with a peak of 1.6 GB.

``make pnr-syn_cpar`` ran beside it and has no routed figures. After the clock tree it had
15,503 instances at 41.8% utilization, with +1,163 ps setup and +45.0 ps hold, both the worst
over the two corners with wires estimated from placement, and it needed no hold buffer.
After global routing, which took 31 minutes on about half a core, it had +1,063 ps setup and
+47.6 ps hold, again without repair. The run was stopped in the router.
``cgf_rxa_fas``, ``cgf_syn_irow`` and ``cgf_enc_row`` were run on d49fb37, and ``cgf_syn_cpar``
once more, side by side with two threads each on a shared machine, and each was stopped in the
first pass of the router. Their routed figures, and those of ``cgf_rxa_unpack``, come from the
later runs in "Layouts of 4784fde with the current SDC", where ``cgf_syn_par`` is also
described. After global routing every one met setup and hold with wires estimated from the global
routes, the worst over both corners.

.. list-table:: Parts stopped in the router, after global routing
   :header-rows: 1

   * - Part
     - Instances
     - Setup WNS (ps)
     - Hold WNS (ps)
   * - ``cgf_rxa_fas``
     - 21,035
     - +1,409
     - +22.0
   * - ``cgf_syn_cpar``
     - 15,503
     - +1,063
     - +47.6
   * - ``cgf_syn_irow``
     - 18,788
     - +876
     - +46.2
   * - ``cgf_enc_row``
     - 13,818
     - +1,852
     - +33.5

Each part has its target and is part of ``make pnr``.

``cgf_rxa`` has no logic of its own beyond the wiring of its three modules, so its parts
cover the whole unit (55,710 cells against 54,643 flat, because synthesis no longer
optimizes across the module pins). The own logic of ``cgf_syn`` is the handoff control and
the first input stage. Its synthesis (``make synth-syn`` with
``CGF_BLACKBOXES="cgf_syn_col cgf_syn_irow cgf_syn_par cgf_syn_rows cgf_syn_cpar"``) gives
64,933 cells, of which 63,413 are the buffers that join the cut-out pins to the ports. The
own logic of ``cgf_enc`` (``CGF_BLACKBOXES="cgf_enc_row cgf_enc_col"``) is the parity
packing and the parity ring of 16 fakeregfile_128x64 macros, 26,711 cells in all with 1,620
flops and up to 5,669 buffers. It is not a module either, so it is not laid out.
The ``cgf_enc_row`` row is from the encoder with its synchronous restart, and the
``cgf_enc_col`` row from the encoder before it, whose column side differs by a few lines.

Earlier runs
~~~~~~~~~~~~

With the first SDC, whose minimum input delay of 50 ps was measured against the ideal clock,
``make pnr-regen_link`` and ``make pnr-pm`` stopped at hold repair after the clock tree. The
capture flops sit behind the clock tree, so every port-to-flop path lost the insertion
delay. In ``cgf_regen_link`` 616 endpoints missed hold by up to 152 ps, nearly all of them
the 512 flops of ``rgn_data_s1`` behind the port ``buf_out_data``, and repair stopped at its
buffer limit (RSZ-0060) at -98 ps after 1,105 buffers. ``cgf_pm`` stopped the same way at
-216 ps after 7,185 buffers, on the ``pm_info_zeros_s1`` and ``pm_rs_*`` flops. The SDC then
gave every input a minimum delay of 250 ps, 200 ps for the insertion delay of the launching
unit's clock tree at the fast corner plus 50 ps of clock to output, and every unit in the
table of routed units was laid out with that SDC. Today's SDC measures the same 50 ps from
the clock at one of the unit's own flops (see "Constraints").

.. list-table:: Units that are not laid out at full size
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Cells
     - Reason
   * - ``cgf_enc``
     - 443,560
     - Several hundred thousand cells
   * - ``cgf_syn``
     - 357,802
     - Several hundred thousand cells
   * - ``cgf_bch``
     - 327,695
     - Sixteen equal solver lanes. One lane is laid out instead.
   * - ``cgf_rs``
     - 391,957
     - Several hundred thousand cells. Its key equation solver and Chien search are laid
       out on their own.
   * - ``cgf_itr``
     - 1,471,629
     - About 1.5 million cells, and synthesis alone needs 4 to 6 GB (see the scheduler
       area section). The reduced build is the layout candidate.
   * - ``cgf_rvt``
     - 296,187
     - Several hundred thousand cells. The reduced build is the layout candidate.
   * - ``cgf_buf``
     - 970,840
     - Several hundred thousand cells and 508 macros. The reduced build is the layout
       candidate.

Gate-level simulation
---------------------

``make gls-csr`` simulates the ASAP7 netlist of ``cgf_csr`` in Icarus Verilog with the
platform's RVT cell models and ``empty.v`` (``$FLOW_HOME/platforms/asap7/verilog/stdcell``).
It takes the netlist of ``make synth-csr`` by default, and a routed one can be given instead,
for example ``GLS_CSR_NETLIST=build/synth/pnr-csr/results/asap7/cgf_csr/base/6_final.v``.
The netlist module is renamed to ``cgf_csr_gate`` and runs beside the RTL in
``dv/syn/tb_gls_csr.sv``, both on the same inputs, and every netlist flop starts at X. From
the third cycle of the first reset on, every output but ``prdata`` has to be known in every
cycle and equal to the RTL wherever the RTL is known, and ``prdata`` has to be known and equal
on every read. The testbench reads the reset values of ``ID``, ``FEC_CTRL``, ``LOOP_CTRL``,
``SD_THR`` and ``SF_THR`` and a ``SCRATCH`` write against the register table, raises and clears
the LOF interrupt, and then makes 1,000 random transfers to mapped and unmapped words with
random status inputs, pulsing ``rst_n`` alone, ``presetn`` alone and both in mid-traffic.

The inputs are first set at time 1 and not at time 0. An ``always @(*)`` block in Icarus
only runs when one of its inputs changes, and with ``paddr`` at 0 from the start the RTL's
address decode stayed X on the first read of ``ID``.

It passes on the netlist of ``make synth-csr`` and on the routed netlist of ``make pnr-csr``,
in one to two minutes each. The cell models give the flops no delay, so this is a check of
function and reset only.
It was also run with two faults put into a copy of the netlist (the inverter on ``irq``
swapped for a buffer, and the reset pin of the ``csr_loop_line`` flop tied high), and it
failed on both. With the instances in the generate loop described below it passes on the
netlist of ``make synth-csr`` and on a routed netlist of a later ``make pnr-csr`` run given
through ``GLS_CSR_NETLIST`` (3,096 cycles, 3,093 compares of 627 output bits, no cycle with an
RTL bit unknown, on each), and it failed with ``irq`` of the RTL copy computed wrongly.

The lockstep compare lives in ``dv/syn/gls_compare.sv`` and is shared by every gate-level
testbench. Each unit has its own ``dv/syn/tb_gls_<unit>.sv`` with the two instances and the
stimulus, and ``make gls-<unit>`` builds it the same way, with the macro models of
``rtl/lib/asap7/models`` beside the cell models.

In each testbench the netlist and the RTL are the two passes of one generate loop (copy 0 the
netlist, copy 1 the RTL). Each pass declares the unit's outputs as its own wires, connects the
instance with ``.*`` and packs the outputs once into the vector that the compare reads, so the
inputs come from the testbench by name and no port is listed twice. Icarus 13 binds ``.*``
through the enclosing generate scope and stops with an error when a port has no net of its
name. Connecting by name did not change what is compared. With the earlier named-input version
and with the loop, ``tb_gls_csr`` made 3,093 compares of all 627 output bits on the same
netlist, as with the explicit lists. The gap was in the compare itself, which skips a bit
wherever the RTL is X or Z, so an RTL output left unconnected was never compared and the run
still passed (shown with ``rgn_mfas`` of the RTL copy held at Z). The compare now also fails
when any output bit was never known in the RTL during the run, and its closing line gives the
compares, the output width and the number of cycles with an RTL bit unknown.

``make gls-regen_link`` runs the routed netlist of ``make pnr-regen_link`` (or the one named
by ``GLS_REGEN_LINK_NETLIST``) against the RTL, which takes the behavioral
``rtl/lib/cgf_ram_1r1w.v`` for its pace ring while the netlist has the ``fakeregfile_128x64``
model. Every output must be known from the third cycle of reset on and equal to the RTL
wherever the RTL is known. The stimulus is random on every input, with one rule: a frame
start is read out only after it was written into the queue, as in the core, because an
unwritten queue entry is X in both copies. Two runs of 7,318 cycles, each longer than the
5,818-cycle pace delay, are separated by a reset, so the pace ring returns its requests
before and after a reset. The test also fails when no transmit request or no frame start
comes out of the netlist. It passes on the routed netlist (14,649 cycles, 2,239 transmit
requests and 852 frame starts), in about a minute. With ``rgn_rs`` inverted in a copy of
the RTL standing in for the netlist, it failed. The testbench with the generate loop has been
run on the netlist of ``make synth-regen_link`` only, given through ``GLS_REGEN_LINK_NETLIST``,
where it passes with the same counts (14,649 cycles, 14,646 compares of 524 output bits) and
fails with ``rgn_rs`` of the RTL inverted. It has not been run on a routed netlist again.

Reset from X
~~~~~~~~~~~~

``make gls-reset-<run>`` checks that a synthesized netlist comes out of reset with its
control outputs known. Every flop and macro word of the netlist starts at X in Icarus, with
the cell models and the macro models of ``rtl/lib/asap7/models``. The testbench
(``dv/syn/tb_gls_reset.sv``) holds every reset input low for five cycles with every other
input at 0, releases them together and then checks on each of the next 200 cycles
(``GLS_RESET_CYCLES``) that every control output is 0 or 1. An output bit that is X or Z on
any of those cycles fails the run. ``<run>`` names a synthesis run (``csr``, ``itr-own``,
``term``), whose netlist is used unless ``GLS_RESET_NETLIST`` names another, and
``make gls-reset`` runs them all.

The testbench is the same for every unit. ``scripts/gls_reset_ports.py`` reads the port list
from the netlist and writes the declarations, the instance and the checks into an include
file. It also sorts the outputs. Valids, readies, strobes, resets, status flags and counters
are control outputs. A data output is one that is read only under its own valid or strobe,
for example a data word with its index and slot, a syndrome or a flip map, and these are
left out. The script lists them by unit, each with the valid it belongs to, and stops when a
listed output is missing from the netlist. The closing line counts the data outputs that are
still unknown, for information only. ``cgf_enc`` and ``cgf_itr_flip`` have data outputs only
(the parity ring read data, and the flip matrix and row accumulator), so the check does not
apply to them. ``cgf_bch`` has no data output in this sense, because the interface keeps its
results at zero while ``bch_out_valid`` is low.

Before the run Yosys splits every net of the netlist into single bits (``splitnets -ports``),
because Icarus compiles a vector that is read bit by bit in more than quadratic time. A
5,000-bit vector read through 5,000 buffers took 14 s to compile and a 10,000-bit one 100 s,
and the terminal top, with syndrome ports of 30,690 bits, was still compiling after 27
minutes. Icarus also binds module ports in about quadratic time (0.9 s for 5,000 scalar ports
and 3.1 s for 10,000), and with its 62,744 port bits split the compile of ``cgf_syn`` was
stopped after 18 minutes. The script therefore writes a copy of the split netlist whose only
port is ``clk``, with every other port turned into an inner net, and the testbench drives and
reads those nets by hierarchical name (``u_gate.rst_n``).

To check that the test can fail, we tied the reset pin of the ``csr_loop_line_q`` flop high in
a copy of the ``cgf_csr`` netlist. ``csr_loop_line`` then stayed unknown from the sixth cycle
after the release, and the run failed.

The inputs stay at 0 throughout, so an unknown value that reaches a control output only with
traffic (a valid computed from a word read out of a macro, for example) is not found here.
The lockstep tests of ``cgf_csr`` and ``cgf_regen_link`` above cover that for their units.

.. list-table:: Reset from X, ``make gls-reset-<run>`` on the netlist of ``make synth-<run>``
   :header-rows: 1

   * - Run
     - Netlist tree
     - Control outputs (bits)
     - Data outputs left out (unknown at the end)
     - Time and peak memory (split, compile and run)
     - Result
   * - ``csr``
     - af7a27c
     - 20 (627)
     - 1 (0)
     - 21 s, 0.13 GB
     - Pass
   * - ``pm``
     - af7a27c
     - 11 (259)
     - 0
     - 30 s, 0.38 GB
     - Pass
   * - ``rxa``
     - af7a27c
     - 7 (7)
     - 14 (11)
     - 48 s, 0.54 GB
     - Pass
   * - ``bch``
     - d90c718
     - 4 (529)
     - 0
     - 4 min 9 s, 3.3 GB
     - Pass
   * - ``txf``
     - 85e9515
     - 11 (57)
     - 8 (0)
     - 24 s, 0.36 GB
     - Pass
   * - ``regen_link``
     - cd5a0f5
     - 4 (11)
     - 2 (0)
     - 9 s, 0.07 GB
     - Pass
   * - ``syn``
     - d90c718
     -
     -
     - Compile stopped after 18 minutes at 3.3 GB with split ports, and after 16 minutes at 3.4 GB with ``clk`` alone
     - Does not fit, not run
   * - ``term``
     - d90c718
     -
     -
     - Compile stopped after 27 minutes at 0.7 GB as written, and after 28 minutes at 1.0 GB with split ports
     - Does not fit, not run

Every run that passed shows its control outputs known already in the last reset cycle. The
``cgf_syn`` netlist has 357,802 cells and 62,744 port bits, and the terminal top 119,054 cells
and 215,632 port bits, with about 109,000 buffers between its cut unit pins. The
terminal top has not been tried with ``clk`` as its only port, and the regenerator top, of the
same port count, has not been tried at all. ``cgf_rs``, ``cgf_rvt``, ``cgf_buf`` and the
three parts of ``cgf_itr`` have no netlist of the current RTL here, so their runs were not
made. ``make gls-csr`` passes on the netlist of af7a27c (3,096 cycles, 3,093 compares of 627
output bits), and ``make gls-regen_link`` on the netlist of ``make synth-regen_link`` of
cd5a0f5 (14,649 cycles, 14,646 compares of 524 output bits).

Gate-level top tests
--------------------

``make gls-top-<unit>`` runs one test of the terminal testbench in Verilator with the mapped
netlist of ``make synth-<unit>`` in place of that unit's RTL. Every other unit stays in RTL, and
every word, flag and count is checked against the C model exactly as in ``make test-top``. The
netlist is read from ``build/synth/<unit>``, or from the folder given by ``GLS_TOP_SYNTH``.
``cgf_itr`` is taken in the three parts it is synthesized in (``gls-top-itr-own``,
``gls-top-itr_state`` and ``gls-top-itr_flip``), each with the other two in RTL. ``make
gls-top`` runs every part whose netlist exists, one after another, and fails if a netlist is
missing or a run fails. ``make gls-regen`` does the same for ``cgf_regen_link`` in the
regenerator testbench. A run passes only with the testbench's own ``PASS`` line and a zero exit
code. ``make gls-top-rtl`` runs the same build and test with every unit in RTL, so that a
netlist failure can be told from one of the build.

The test is ``ber-threshold`` of ``make test-top``. It has seed 5, random placement and errors
at the threshold BER of 3.76e-3 on three blocks, each of which must decode without a residual
error. ``cgf_pm`` runs ``pm-random`` instead (seed 41), which adds random injector hits to the
same errors and checks the corrected-bit counts of every block and the latched counters against
the model, because ``ber-threshold`` does not look at them. The regenerator runs
``conv-sf-sf`` (seed 1, errors at the threshold on three blocks, every transmitted line word
equal to the model's re-encoding). The build uses ``--x-initial unique --x-assign unique`` and
every run ``+verilator+rand+reset+2`` with the seed of its test, so the netlist starts from
random flop state, as at power-up.

The bound checkers and cover points that look inside the unit are left out of its build, and
all others stay in.

.. list-table:: Checkers left out of a gate-level top build
   :header-rows: 1
   :widths: 20 80

   * - Netlist
     - Left out
   * - ``cgf_csr``
     - ``cgf_csr_chk.sv``
   * - ``cgf_pm``
     - ``cgf_pm_chk.sv``
   * - ``cgf_rxa``
     - ``cgf_rxa_chk.sv``, ``cgf_rxa_frame_chk.sv``, ``cgf_cov_rxa.sv``
   * - ``cgf_txf``
     - ``cgf_txf_chk.sv``, ``cgf_cov_txf.sv``
   * - ``cgf_enc``
     - ``cgf_enc_chk.sv``
   * - ``cgf_syn``
     - ``cgf_syn_chk.sv``
   * - ``cgf_bch``
     - ``cgf_bch_chk.sv``, ``cgf_cov_bch.sv``
   * - ``cgf_rvt``
     - ``cgf_rvt_chk.sv``, ``cgf_cov_rvt.sv``
   * - ``cgf_rs``
     - ``cgf_rs_chk.sv``
   * - ``cgf_buf``
     - ``cgf_buf_chk.sv``
   * - ``cgf_itr`` parts
     - ``cgf_itr_chk.sv`` and ``cgf_cov_itr.sv``, and for ``itr-own`` also ``cgf_cov_core.sv``,
       which reads ``itr_busy`` inside ``cgf_itr``
   * - ``cgf_regen_link``
     - none

Netlist copies
~~~~~~~~~~~~~~

The mapped netlist keeps the port names but drops the internal nets, and each flop is named
after its register bit (for example ``\pm_blk_ones_q[3]$_DFFE_PN0P_``). The testbench reads
the block results and the open interval counters of ``cgf_pm`` by name, so
``dv/syn/gls_top_probe.py`` copies the netlist and adds a wire of each such name, driven from the
Q or QN pins of the register's flops. It stops if a bit has no flop. All 14 registers were found
at their RTL widths in the ``cgf_pm`` netlist, two of them as nets of the netlist itself.

The same copy declares each parameter that a top sets on the unit, with the value the netlist
was synthesized at, and stops the simulation if an instance gives another value. Only
``CGF_LOF_FRAMES`` of ``cgf_rxa`` (2,568 frames) is handled this way. The CI build of the
testbench shortens it to 24 frames, so the gate-level builds leave out ``CGF_TB_LOF_FRAMES`` and
keep the default of 2,568 frames throughout, as ``make top-lof-full`` does. None of the three
tests loses frame.

Cell models
~~~~~~~~~~~

The combinational cells come from the platform's RVT models. Its flops are UDP tables, which
Verilator 5.052 runs differently from Icarus. Where one such flop feeds another, the second can
take the first one's new value on the same edge, so a two-flop synchronizer lets its reset go
after one edge instead of two. With the platform's models, ``make gls-top-csr`` stopped in
cycle 383 on ``a_first_lat`` of ``cgf_rxa_chk``, because the datapath reset was released a cycle
early. We then built ``tb_gls_csr`` by hand with Verilator on the same files as ``make gls-csr``
and the same netlist. It failed with 586 mismatches from cycle 6 (``pready``, ``csr_dp_rst_n``
and ``csr_dp_run`` a cycle early), while ``make gls-csr`` passes in Icarus. Our netlists use two
flops, ``DFFASRHQNx1_ASAP7_75t_R`` and ``DFFHQx4_ASAP7_75t_R``, and ``dv/syn/gls_top_cells.v``
models both from the ff groups of their Liberty views. With these two models in place of the
platform's sequential file, the same hand-built ``tb_gls_csr`` passes in Verilator with the
counts of Icarus (3,096 cycles, 3,093 compares of 627 output bits). A netlist with any other
flop cell does not build. Every module runs at a timescale of 1 ns/1 ps
(``--timescale-override``), because the cell models carry one and our files do not.

Runs
~~~~

These runs used the netlists of ``make synth-<unit>`` on the RTL of ``d90c718``. Each build had
two compile jobs on a machine shared with layout and synthesis runs (load average 19 to 25 on
8 cores), and its peak memory is the largest resident size of one process. Build time is
mostly C++ compilation at ``-O1``.

.. list-table:: Gate-level top runs
   :header-rows: 1
   :widths: 22 10 20 12 12 24

   * - Netlist (command)
     - Cells
     - Test (seed)
     - Build, peak memory
     - Run, peak memory
     - Result
   * - none (``make gls-top-rtl``)
     -
     - ``ber-threshold`` (5)
     - 8 min 14 s, 1.0 GB
     - 1 min 33 s, 0.02 GB
     - pass, 7,193 client words and 12,495 transmit line words checked
   * - ``cgf_csr`` (``make gls-top-csr``)
     - 7,737
     - ``ber-threshold`` (5)
     - 9 min 53 s, 1.0 GB
     - 31 s, 0.03 GB
     - pass, 7,193 and 12,495 words checked
   * - ``cgf_pm`` (``make gls-top-pm``)
     - 30,892
     - ``pm-random`` (41)
     - 6 min 51 s, 1.0 GB
     - 35 s, 0.03 GB
     - pass, 7,938 and 13,260 words checked
   * - ``cgf_rxa`` (``make gls-top-rxa``)
     - 54,643
     - ``ber-threshold`` (5)
     - 8 min 15 s, 1.3 GB
     - 39 s, 0.03 GB
     - pass, 7,193 and 12,495 words checked
   * - ``cgf_regen_link`` (``make gls-regen``)
     - 3,734 and one macro
     - ``conv-sf-sf`` (1)
     - 5 min 11 s, 0.8 GB
     - 43 s, 0.03 GB
     - pass, 9,439 transmit line words checked

To see that the runs can fail, two flops had their D inputs swapped in a copy of a netlist,
given to the target through ``GLS_TOP_SYNTH``. With
``pm_blk_ones_q[0]`` and ``[1]`` swapped in ``cgf_pm``, ``gls-top-pm`` failed on the
corrected-bit counts of blocks 2 and 3 (4 failed checks). With ``rxa_info_data[100]`` and
``[101]`` of ``u_unpack`` swapped in ``cgf_rxa``, ``gls-top-rxa`` failed with 6,444 failed
checks, and with ``rgn_s_tdata[200]`` and ``[201]`` swapped in ``cgf_regen_link``,
``gls-regen`` failed with 4,672.

``cgf_syn`` and ``cgf_bch`` have no gate-level top result. Their builds were stopped
whenever the available memory of the machine fell under 3 GB, to leave room for the layout and
synthesis runs beside them. The first build of ``make gls-top-syn`` (357,802 cells, a 50 MB
netlist) was stopped after 22 minutes in Verilator's front end, which held 3.3 GB resident and
had not yet written any C++. The second, at ``-O0``, was stopped within a minute, at the same
size. ``make gls-top-bch`` (327,695 cells, 42 MB) was stopped within a minute, at 3.4 GB, and
was not tried again. ``cgf_txf``, ``cgf_enc``, ``cgf_rvt``, ``cgf_rs``, ``cgf_buf`` and the
three parts of ``cgf_itr`` had no netlist of ``make synth-<unit>`` in this tree, so ``make
gls-top`` fails on them.

Reduced build
-------------

``cgf_buf`` and ``cgf_rvt`` elaborate with ```define CGF_SMALL`` and take every size from the
include files. Only the array side of the buffer shrinks. The delay ring, the pacing RAM, the
RS corrections and the received parity store keep their full-size frame, because the info
words stay 512 bits wide and the block keeps its 1,912 of them. So the reduced ``cgf_buf``
still holds three 2,048 by 542 banks, and a formal run over the buffer delay sees a
5,800-cycle depth.

.. list-table:: Sizes that change in the reduced build
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Full size
     - Reduced
   * - Array grid (``CGF_GRID``)
     - 1,024
     - 16
   * - Tile (``CGF_TILE``) and banks per bitmap (``CGF_NTILE``)
     - 32 and 32
     - 8 and 2
   * - Solver lanes and groups per half-pass
     - 16 and 64
     - 4 and 4
   * - Bitmap bank, words by bits
     - 32 by 1,024
     - 2 by 64
   * - ``cgf_rvt`` row vectors
     - 1,024 bits
     - 16 bits
   * - ``cgf_rvt`` record store, words by bits
     - 128 by 528
     - 8 by 60

The flip merger pairs two solver groups into one tile row, so the reduced tile is 8 by 8
(twice the 4 lanes) and not 4 by 4. In the readout we replaced the full-size constants of the
funnel (its width, the part of the second row, the last column of a one-row word) by
expressions of the include sizes, and added a mask that drops info bits past
``CGF_INFO_BITS``. At full size these expressions give the old values and the mask is all
ones, so the full-size logic is unchanged. We checked this once by hand with a Yosys
equivalence run (``equiv_make``, ``equiv_simple``, ``equiv_induct``) of ``cgf_buf_readout``
and ``cgf_buf_par`` at full size against their text before the change, with the RAMs as
black boxes. Every one of the 13,270 and 8,141 equivalence points was proven. This run is not
a make target. ``cgf_rvt`` needed no change. The received parity compares of ``cgf_buf_par``
keep their full-size stream positions and are not valid in the reduced build.

``make elab-buf-small`` and ``make elab-rvt-small`` run the structural checks of
``syn/elab_check.ys`` on the reduced builds and are part of their unit tests. Neither
reduced build has been synthesized or laid out.

Scheduler area
--------------

``cgf_itr`` keeps the decoder state of a whole block in flops, which makes it the largest
unit. Almost all of its logic is repeated once per syndrome entry or per crossing index, and
it falls into five parts:

- The flip-matrix decode in ``cgf_itr_flip`` turns the six events of each of the 16 lanes
  into a 1,024-bit line and registers the 16 by 1,024 matrix.
- The accumulator Horner steps are one constant linear map per accumulator entry, for 1,024
  entries of 30 bits.
- The syndrome write muxes of the 1,016 SR and 1,023 SC entries pick between the handoff
  load, the column parity update, the solver input write-back, the clear and the fold.
- The fold matrices multiply each accumulator by alpha^(7j) on its way into SR. The fold
  into SC is a plain XOR.
- The read muxes pick one group of 16 syndromes out of 128 for the solvers, in two
  registered stages.

``make area-itr`` synthesizes each module of ``cgf_itr`` with generic Yosys cells and
without ABC, and the cuts in ``dv/unit/itr/itr_area_parts.sv`` each leave one part out, so
a part is the difference between two runs. The decode is the cut of ``cgf_itr_flip`` that
keeps only ``itr_flip_map``, and the accumulators are the rest of ``cgf_itr_flip``. The
scheduler's own logic in ``cgf_itr`` (sequencer, pipelines, undo locators, solver input and
output) is run with both submodules as black boxes. Flops are counted with their part. The
before column is the previous RTL run through the same commands, except for the decode,
which did not change and was run once. Without ABC a mux with a constant input stays a mux,
so every count is higher than in a mapped netlist. The scheduler's own count, for example,
holds 84,068 two-input muxes, and its only wide muxes are the 48 undo locator tables
(``cgf_gf_exp_tab``). The two changes below remove logic outright, so they show up in the
same way after mapping.

.. list-table:: Generic cells of ``cgf_itr`` by part (``make area-itr``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Before
     - After
     - Change
   * - Flip-matrix decode with the matrix flops
     - 306,624
     - 306,624
     - 0
   * - Accumulator Horner steps with the accumulator flops
     - 224,258
     - 199,683
     - -24,575
   * - ``cgf_itr_state``: SR and SC flops, write muxes, folds, read muxes, nonzero tree
     - 592,597
     - 522,777
     - -69,820
   * - Scheduler logic in ``cgf_itr``
     - 110,638
     - 110,638
     - 0
   * - Total
     - 1,234,117
     - 1,139,722
     - -94,395

The state module splits as follows after the change. The read muxes take 69,109 cells (the
module less the cut without its read port) and the folds into SR and SC take 200,748 (that
cut less the one with the folds tied off). The remaining 252,920 are the SR and SC flops,
the write muxes, the column parity step and the nonzero tree. The read muxes and the folds
did not change, so the whole reduction of the state module is in the last group.

``make synth-itr`` with hierarchical synthesis (``SYNTH_HIERARCHICAL=1``) finished once, on
the RTL before the two reductions below, in 89 minutes at a peak of 6.2 GB. It mapped to
1,471,629 ASAP7 cells: 725,749 in ``cgf_itr_state``, 575,978 in ``cgf_itr_flip`` and 169,902
in the scheduler's own logic. Its static timing did not finish with the earlier
``syn/sta.tcl``. A flat ``make synth-itr`` of the reduced RTL was started later and stopped by
the out-of-memory killer after 42 minutes, in ABC, at 4.2 GB, while other builds shared the
machine. The scheduler is therefore timed in parts: ``make synth-itr-own`` maps its own logic
with ``cgf_itr_state`` and ``cgf_itr_flip`` as black boxes, whose pins get the port budgets
as in the tops, and ``make synth-itr_state`` and ``make synth-itr_flip`` map the two modules
on their own. All three now have figures in the unit results table.

.. list-table:: The scheduler in parts, current RTL
   :header-rows: 1
   :widths: 34 16 16 17 17

   * - Run
     - Cells
     - Input bits
     - Synthesis
     - Timing
   * - ``make synth-itr_state``
     - 663,823
     - 92,930
     - 38 min, 2.7 GB
     - 4 min, 4.1 GB
   * - ``make synth-itr_flip``
     - 594,623
     - 1,059
     - 39 min, 2.1 GB
     - 3 min, 2.7 GB
   * - ``make synth-itr-own``
     - 279,612
     - 110,355
     - 11 min, 1.4 GB
     - 1 min, 1.9 GB

Synthesis times are wall times on the shared machine, and memory is the peak resident size.
In ``make synth-itr-own`` 108,795 of the cells are BUFx2 cells that join an input port
straight to an output port, on wires that run between the pins of the two black boxes, so
the scheduler's real logic is about 171,000 cells. With the two modules that makes about
1.43 million cells for ``cgf_itr``, close to the 1,471,629 of the hierarchical run on the
older RTL. Every part keeps more than 1.5 ns of slack before placement. The worst paths of
``cgf_itr_state`` and ``cgf_itr_flip`` start at their input ports (``syn_cpar_group`` into the
syndrome store ``itr_sc_q``, 16 levels, and ``itr_ev_pos_s14`` into ``itr_flip_map``,
11 levels). In ``make synth-itr-own`` the worst path runs from ``buf_rd_slot`` through 9
levels to the ``itr_clr_valid_s14`` pin of the state module, and so is covered by the budgets
on both sides. A path that crosses from the scheduler into a part is timed only against the
625 ps budget at the part's pin, as for the units in the tops. The tightest hold checks at
the fast corner are +43.2 ps (state), +43.6 ps (flip) and +34.4 ps (own logic).

Two parts were reduced. Neither changes the schedule, the latency or a port, and the outputs
are bit-exact.

The column parity step (multiply by alpha^(30j) and add the update) was built into every
one of the 1,023 SC entries, although one update only ever touches the 17 columns of one
group. It is now computed once for the addressed group. A 64-to-1 read picks the group's 17
syndromes from SC, 17 copies of the step follow, and each column takes its own lane of the
result through the same priority as before. The read puts six mux levels in front of the
step, which leaves the path well inside the cycle.

The accumulator step was built from its two constant matrices as one XOR reduction per
output bit. It is now built from XOR pairs shared between the 30 output bits, found by
greedy pair elimination in ``scripts/gen_itr_xor.py`` and kept in
``rtl/itr/cgf_itr_acc_xor.vh``. That is 135 XORs per entry against 208 from the matrices
(Yosys merges the matrices down to 159 on its own). The include covers both builds, and
``cgf_itr_flip`` checks it against the matrices at elaboration, so a stale table stops the
build. Each signal of the network holds one bit per entry of a group, so the simulator runs
it on words, and the full-size run of ``make test-itr`` takes 25 s of simulation against 20 s
before.

The other parts were left as they are. The decode has to XOR its six events, because a flip
and its undo in one group must cancel. The read muxes are already a minimal tree of 127
two-input muxes per bit, and each source of a write mux is used by the schedule. The folds
are now the largest part that could still shrink. The row fold could be spread over a few
drain cycles so that several rows share one alpha^(7j) matrix, but a cut would then have to
stop a fold in progress before the next handoff loads, and we have not done it.

The changed RTL passed ``make test-itr`` (full size against the C model, and the reduced
build), ``make test-rvt``, ``make top-run-ber-threshold``, ``make top-run-revert-full-group``
and ``make top-run-pm-random``.

Reduced build of the scheduler
------------------------------

With ```define CGF_SMALL`` ``cgf_itr`` runs the same 14 half-passes on the 16 by 16 array
with four solver lanes and four groups. A half-pass keeps its 24 drain cycles, and the tail
after handoff C stays at 40 cycles. The array has a single info row, which handoff A loads,
so row pass 1 has no hidden part and runs whole after handoff C. The sizes that the
scheduler takes from the include files are listed below.

.. list-table:: Scheduler constants of the reduced build
   :header-rows: 1
   :widths: 40 30 30

   * - Constant
     - Full size
     - Reduced
   * - ``CGF_HP_ISSUE`` and ``CGF_HP_CYCLES``
     - 64 and 88
     - 4 and 28
   * - ``CGF_DECODE_CYCLES``
     - 1,184
     - 404
   * - ``CGF_RP1_HIDDEN`` (hidden groups of row pass 1)
     - 61
     - 0
   * - ``CGF_HAND_A_ROWS``
     - 887
     - 1
   * - ``CGF_CPAR_COLS`` and ``CGF_CPAR_GROUPS``
     - 17 and 61
     - 4 and 4

``make test-itr-small`` runs the unit testbench at this size. The C model only works in
GF(2^10), so the testbench compares against its own whole-pass reference decoder and the
invariant at every half-pass boundary. It takes about one CPU minute including the build and
is part of ``make test-itr``.

Syndrome generator and buffer area
----------------------------------

Before the rework below ``cgf_syn`` and ``cgf_buf`` mapped to 477,956 and 913,995 ASAP7 cells, which together with
``cgf_itr`` puts the design well above the plan's 1.5 million. ``make area-syn`` and
``make area-buf`` break both units into parts the same way as ``make area-itr``: each submodule
is synthesized alone with generic Yosys cells and without ABC, and the unit itself is run with
its submodules as black boxes. Two things differ. The flops are legalized to the plain and
asynchronous-reset kinds that ASAP7 has (``dfflegalize``), so a flop enable or a synchronous
clear is counted as the mux or gate it becomes in the mapped netlist. And ``cgf_buf`` is read
with the ASAP7 RAM wrappers, so an array of 4,096 bits or less is counted as flops and the
macros are black boxes that count one cell each. The bitmap part is one ``cgf_buf_bitmap``, and
the unit holds three. Most runs take a minute or two, and the flip merger took about 15 minutes
on a loaded machine. The before column is the previous RTL run through the same commands.

.. list-table:: Generic cells of ``cgf_syn`` by part (``make area-syn``)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Before
     - After
     - Change
   * - Column syndromes (``cgf_syn_col``)
     - 125,313
     - 81,630
     - -43,683
   * - Row contributions of an info word (``cgf_syn_irow``)
     - 23,897
     - 16,060
     - -7,837
   * - Row syndromes (``cgf_syn_rows``)
     - 274,978
     - 119,757
     - -155,221
   * - Parity stream (``cgf_syn_par``)
     - 38,794
     - 38,794
     - 0
   * - Column parity updates (``cgf_syn_cpar``)
     - 11,276
     - 11,276
     - 0
   * - Word tracking and handoffs in ``cgf_syn``
     - 1,618
     - 1,618
     - 0
   * - Total
     - 475,876
     - 269,135
     - -206,741

.. list-table:: Generic cells of ``cgf_buf`` by part (``make area-buf``)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Before
     - After
     - Change
   * - Flip merger (``cgf_buf_flips``)
     - 273,982
     - 228,400
     - -45,582
   * - Three bitmaps (``cgf_buf_bitmap``, 97,945 each, 128 macros each)
     - 293,835
     - 293,835
     - 0
   * - RS corrections (``cgf_buf_rs``, 33 macros)
     - 51,024
     - 38,790
     - -12,234
   * - Readout (``cgf_buf_readout``)
     - 34,913
     - 34,913
     - 0
   * - Received parity store (``cgf_buf_par``, 48 macros)
     - 17,321
     - 16,808
     - -513
   * - Delay buffer (``cgf_buf_delay``, 42 macros)
     - 4,229
     - 4,229
     - 0
   * - Pacing (``cgf_buf_pace``, one macro)
     - 343
     - 343
     - 0
   * - Slot bases and port activity in ``cgf_buf``
     - 208
     - 208
     - 0
   * - Total
     - 675,855
     - 617,526
     - -58,329

Both units spent most of their logic on steps that were built once per syndrome entry, per
column or per lane, although a cycle only ever needs a few of them. Six of those were reduced.
None changes a port, a latency or a handoff, and every value that the next unit takes (at a
strobe with ``syn_hand_ok`` high, or with a valid) is the same as before.

The column syndromes of ``cgf_syn`` were stepped in place. An info word was rotated onto its 993
columns by a 10-stage barrel shifter, and each column had its own touch and load flags and a mux
that picked between the Horner step and the held value. Now the state itself is kept rotated.
Position k holds column (c0 + k) mod 993, where c0 is the first column of the next word, so a
word always lands on positions 0 to 511 and the turn by 512 after each word is plain wiring.
Only positions 0 to 511 have a Horner step, and there is no per-column select left. Only words 0
and 1 of a block load instead of stepping (all positions, then positions 0 to 480), so two flags
replace the per-column load mask. The 1,912 words of a block fill exactly 986 rows less the 154
virtual zeros, which brings the state back to column order after the last word, in time for
handoff A. Between the handoffs ``syn_col`` now shows the rotated state, which the scheduler
never loads, and a block that breaks off and restarts comes back to column order only if it then
arrives whole, which is exactly when ``syn_hand_ok`` is high.

The row syndromes took an info contribution from two general sums (the word's first and second
row), each gated into every one of the 986 rows behind its own row compare, plus a clear. Now
the row in progress is summed in one 30-bit register, and a row is written once, by the word
that holds its last column. Every row is left with one load mux and one gated XOR for its parity
record, and the row select is a 32 by 32 decode of the row number. This relies on the parity of
a row coming after the row's last information bit, which the frame plan guarantees with at least
62 line words to spare (``doc/spec.rst``).

``cgf_syn_irow`` looked up six powers of alpha in the 1,024-entry table, for S1, S3 and S5 of
both rows. It now looks up only alpha^(511-c0), one cycle earlier from the column counter of the
next word, and forms the cube and the fifth power with one square, one fourth power and two
general multiplies. The second row's powers are the first row's times the constants alpha^(-30),
alpha^(-90) and alpha^(-150).

In ``cgf_buf_flips`` the rotation of each of the 16 lanes into bank order was written as a part
select at 1024 - 32P, for which Yosys built about 45,000 more muxes than a rotation needs. It is
now a five-stage rotation on the pair index P. ``cgf_buf_rs`` kept the counts of its 96 frame
rows (42 bits each) in a second array of 4,032 bits, just under the flop limit of the wrappers,
with its own write decode and 96-to-1 read. The counts now share the word of the record macros,
which are 33 fakeregfile_128x64 either way, because the 2,049 record bits leave 63 bits spare.
``cgf_buf_par`` picked the three words of a tile column from its four banks with 4-to-1 muxes
and then cut the 960-bit chunk out of them. It now takes the four bank words in bank order and
rotates once by 512 (k0 mod 4) + 64 off + 12, with the largest step first, so that the later
steps keep only the bits that the chunk needs. This one saves only 513 cells, because Yosys had
already built the old selects compactly.

Every change keeps the combinational paths of the unit at or below their old depth. The rotated
column state replaces the 10-stage rotator before the column registers with plain wiring, and
the Horner step after them loses its select. The row write passes the new sum through one XOR,
the load mux and the parity XOR, where the old one passed the contribution through three XORs
and their gates. The old worst path of ``cgf_syn`` ran from ``syn_info_col_s1`` through the
exponent arithmetic and the table into ``syn_pow_next_s2`` (24 levels). Its table lookup now
starts from the column counter a cycle earlier, behind one subtract, and the multiplies that
follow take about 13 levels by our count. The flip rotation is five mux levels straight from the
pair index, where the part select first subtracted and then shifted, on the old worst path of
``cgf_buf`` (``itr_flip_group`` to ``buf_flp_mask_q``), and the parity chunk is five levels, as
the two selects before it were. The counts now come from the macros' read port, as the records
always did. The two load flags of the column step now drive 15,360 gates between them, where
each column had a flag of its own, so layout has to buffer them as it already buffers the word
valid that enables all 29,790 column flops. ``make synth-syn`` on the reworked RTL gives 357,181 cells and
68,002 flops, against 477,956 and 70,426 before, 25% fewer cells. ``make synth-buf`` gives
970,840 cells, more than before the rework, because the unit has gained logic and 81 macros
since that run (508 against 427), so the two totals do not isolate the rework.
``make area-buf`` gives its saving in generic cells. Its worst flop-to-flop path
now runs from ``syn_info_col_s1`` to ``syn_sum_first_s2`` in ``cgf_syn_irow`` (19 levels,
+2,105 ps), where it was 24 levels into ``syn_pow_next_s2`` before.

The rest was left as it is. Each bitmap bank needs its own clear, write XOR and 32-to-1 line
select, because its read data is its own, and these are 290,000 of the buffer's cells. The flip
merger still holds 49,152 flops, each with an enable, and a transpose mux for every mask bit. We
also wrote the readout's row rotation as a five-stage barrel, which gave exactly the same count,
so it was left out. The parity accumulators of ``cgf_syn_par`` build both advance matrices and
pick one. A single matrix with a Horner step in front would save about 6,000 cells but would
lengthen the path into the accumulators, so it was not done.

The changed RTL passed ``make test-syn`` and ``make test-buf`` (with ``test-buf-small``), and
the six mutants of the two units were killed (``scripts/mutants_run.sh buf syn``). On one build
of the terminal testbench it passed ``clean-spread``, ``ber-threshold`` (11,203 info-bit flips in
both the design and the model), ``dead-pattern``, ``lof-mid-block``, ``pm-random`` and
``offset`` and ``rs-ber`` (``make top-run-<name>``).

RS record store
---------------

In RS mode ``cgf_buf_rs`` keeps the corrections of each received frame row from the time
``cgf_rs`` finishes the row until the readout reaches it, about 5,700 cycles later. The records
used to be stored by block slot and frame row. That key depends on the MFAS count running on,
and an MFAS jump breaks it. When the far end drops three frames, the aligner counts 16 to 21 and
then takes the received 25, so it never passes a block start, the slot stays the same and
frames 25 to 29 bring frame rows 4 to 23 of the slot a second time. Their records overwrote
those of frames 17 to 21 before the readout had fetched them (``slip-rs`` in the test plan).

We now key each record by where its frame row sits in the delay ring. Every frame row has
exactly one info word that holds its lane 0, the word that opens the row (info word i opens a
row when 4i mod 239 is 0 or above 235). That word is written to the ring once and read back
once, at a position that does not depend on the slot, the index or the MFAS. Each ring bank of
2,048 words is cut into 35 sections of 59 words (the last one 42 words), and each section has
room for one record, 105 in all. The opening words of consecutive frame rows are 59 or 60 ring words apart, so two
records that wait at the same time never share a section. A frame row cut short by a frame slip can
open within 59 words of the next one, but it never gets a decoded record.

The write side follows each word written to the ring. Two cycles after the write, an opening
word notes its section, the low six bits of its ring offset and its slot under its frame row
(32 notes), and clears the section's fresh mark. When ``cgf_rs`` gives a record, the note of its
frame row says where it goes. The record is stored there with the six offset bits if the note
has the record's slot and has not been used. Otherwise the record is dropped and its row reads
as not decoded, which only happens to rows that did not arrive whole. ``cgf_rs`` itself is
unchanged and still names its rows by slot and frame row, which is enough for the short time
between the opening word and the record (one frame row and 85 cycles).

The readout gets the ring position of every word it reads from ``cgf_buf_delay``, three cycles
after the read like the word itself. It computes the section in stage 3. In stage 4 it decides
to fetch at every opening word (and, as before, at any word that reaches a new row) and looks
up the section's fresh mark. The fetch enable and the section are registered, and those two
flops alone drive the read port of the record macros in stage 5. In stage 6 the word takes the
record only when the section was fresh and the six offset bits match its own. Only then is the
fresh mark cleared. A word that reaches a new row without opening it, such as the first word
after a cut frame, therefore never takes a record that was meant for another row.

The read port used to be driven by the stage 4 decision itself, so the row compare and the
enable net into all 33 record macros shared one cycle. The flops leave only the wire and the
buffer tree to the macros in stage 5. This makes the readout one stage longer up to the mask,
and one of the plain delay stages behind the mask is dropped, so the mask is built in stage 7
and the mask, flags and counts still leave at stage 10. Every word meets the same record as
before.

The lookup now comes one cycle before the read, which gives three cases to check. A record
written in the lookup cycle or in the read cycle is not taken, because the lookup saw the
mark from before the write, and it stays fresh until the next opening word in its section
clears it. That is the outcome the interface page gives for a write and a fetch in one cycle.
A claim by an opening word stops the fetch only when it comes before the lookup cycle, as
before. The mark of a taken record is cleared two cycles after its lookup, so the next two
words can still see it set, but they cannot take the record because no two words of a
section have the same six offset bits.

The section of an offset k is k div 59, computed as (k x 1,111) >> 16, which is exact for every
offset below 2,048. The store is 105 records of 2,097 bits (2,049 record bits, 42 count bits and
the 6 offset bits), which still maps to 33 fakeregfile_128x64. The notes, the wider fresh mark
and the pipeline add about 650 flops to ``cgf_buf``. Every new signal is registered before it
meets the macros, except the 32-to-1 select of the note by the record's frame row, which sits
between the registered record key of ``cgf_rs`` and the write port of the macros in place of
the former direct address. The old worst path of ``cgf_buf`` (``buf_rs_frow_s4`` to
``buf_rs_fresh_s5``) now gets its read address from a flop and its fetch enable gains one OR.
That select first sat behind the record ports of ``cgf_buf_rs`` and left +453 ps from
``rs_rec_frow`` to the fresh marks (12 levels) in ``make synth-buf``, so the whole incoming
record is now registered once before the select (about 2,100 flops more). A record arrives
thousands of cycles before its row is read, so the extra cycle changes nothing at the ports.
``make synth-buf`` then gives 976,539 cells, 71,774 flops and 508 macros, +709 ps worst setup
from ``buf_rs_frow_s4`` to ``buf_rs_fresh_s5`` (21 levels), +1,425 ps on the port paths and
-2.3 ps hold before placement on the registered record data into a record macro pin (no
levels, the same kind of path as in ``cgf_rvt``).

With every delay ring entry carrying its word's mode and bypass (542 bits in the same 14
macros a bank) and the mode of each frame row's opening word noted beside its record place,
``make synth-buf`` on e1cead7 gives 977,226 cells, 71,302 flops and 508 macros. Under the current
port budgets the worst setup path is the port ``itr_flip_map`` into a bitmap mask flop, +224.9 ps
(13 levels, arrival 2,880.6 ps), the worst flop-to-flop path
+1,014.8 ps from ``buf_rs_rec_frow_r1`` to a fresh mark (14 levels), and hold -25.0 ps on
``rxa_first`` straight into the write data of a pace ring macro (no levels, the port-into-macro
class that layout repairs). The paragraph below gives the run before that change, with the
earlier SDC.

With the read port of the record macros on flops, ``make synth-buf`` gives 976,850 cells,
71,252 flops (522 fewer, because a 512-bit mask stage went) and 508 macros. The worst setup
path is now on the write side, +970 ps from the registered record frame row
``buf_rs_rec_frow_r1`` through the select of its place note to a fresh mark (15 levels).
The same netlist, timed in OpenSTA with the libraries and SDC of ``syn/sta.tcl``, gives
+2,017 ps from ``buf_rs_frow_s4`` to ``buf_rs_fresh_s5`` (21 levels) and +1,926 ps from the
enable flop ``buf_rs_fetch_s5`` to the ``ren_in`` pins of the 33 record macros. That net is
still one INVx1 on the flop's inverted output, and it takes 1,072 ps alone. The read address
flops reach ``raddr_in`` with +2,706 ps. The port paths keep +1,425 ps, and hold is unchanged
at -2.3 ps on the registered record data into a record macro pin. ``make pnr-buf-small`` has
not been run again, so the buffer tree of the read port after placement is not measured yet.

The bound checker ``cgf_buf_rs_chk`` (in ``dv/checkers/cgf_buf_chk.sv``) asserts that a record
is never written to a section whose record the readout has not fetched (``a_rs_rec_unread``),
that an opening word never clears an unfetched record (``a_rs_claim_unread``), that every place
is in range, and that a record taken by the readout carries the slot and frame row of the word
that opened the row (``a_rs_hit_key``).

Handoff of a block cut short
----------------------------

``cgf_syn`` used to raise ``syn_hand_a`` for every info word 1911 and hand a block with a gap
in its information with ``syn_hand_ok`` low. That was harmless while word 1911 came 2,035 line
words after the block's word 0. An MFAS jump breaks it. When the far end drops frame 18 (frame 2
of block 2), the count runs 16 to 21 and then takes the received 23, so block 2 has seven frames
and its word 1911 comes 255 line words early. ``cgf_itr`` was still decoding block 1 then (the
margin at handoff A is only 191 cycles), the strobe cut that decode and ``a_hand_idle`` stopped
the regenerator testbench (``slip-rs-short``). The same happens in super-FEC mode and with three
frames dropped from frame 6 of a block.

Handoff A now also needs the info chain that ``syn_hand_ok`` already used. ``syn_info_good`` of
word 1911 is high only when every word since word 0 came in sync, in order and with one slot. We
register it twice beside ``syn_a_ok`` (``syn_a_full_s1``, ``syn_a_full_s2``), so the change costs
two flops and an AND in front of the ``syn_hand_a`` flop, with no new logic level on the input
paths. Every word 1911 still ends the block before it. When its own block is not handed, the
pending state goes idle instead of to A, so no B or C can follow for it. A block that is handed
has all 1,912 of its info words in sync on the line, so its handoff A keeps the margin of the
specification. ``make synth-syn`` on the change gives 357,802 cells and 68,004 flops, +1,983 ps worst setup
(a port path) and +30.8 ps hold, so the two flops cost nothing measurable.

``cgf_itr`` is unchanged. A jump that cuts a block's column parity after its handoff B (three
frames dropped from frame 6 of the block before) leaves the scheduler waiting for a handoff C that
never comes. The readout of that block then cuts the wait, and because the block was never
started (``itr_blk_start`` comes only with C), the buffer sends it uncorrected and flagged, as the
model does (``slip-short-three``).

Layouts of 4784fde with the current SDC
---------------------------------------

The layouts below were run on 4784fde with the port delays taken from the unit's own clock tree,
three side by side on an 8-core machine (``make pnr-<unit>``, ``PNR_THREADS=3``). They supersede
the figures of the same units in the tables above (routed with the earlier SDC, or for the
parts, stopped after global routing).
Setup is the worst at the slow corner and hold the worst at the fast corner.

.. list-table:: Routed with the current SDC, 4784fde
   :header-rows: 1

   * - Unit or part (command)
     - Cells
     - Setup WNS (ps)
     - Hold WNS (ps)
     - Router DRC
   * - ``cgf_csr`` (``make pnr-csr``)
     - 10,515
     - +899
     - +30.5
     - 0
   * - ``cgf_rs_kes`` (``make pnr-rs_kes``)
     - 6,246
     - +1,910
     - +48.7
     - 0
   * - ``cgf_rs_chien`` (``make pnr-rs_chien``)
     - 8,460
     - +1,006
     - +50.7
     - 0
   * - ``cgf_rvt`` reduced (``make pnr-rvt-small``)
     - 5,893
     - +1,819
     - +29.7
     - 0
   * - ``cgf_itr`` reduced (``make pnr-itr-small``)
     - 12,701
     - +1,460
     - +28.8
     - 0
   * - One ``cgf_bch`` solver lane (``make pnr-bch_solver``)
     - 19,775
     - +1,845
     - +25.5
     - 0
   * - ``cgf_rxa_fas`` (``make pnr-rxa_fas``)
     - 21,035
     - +1,419
     - +18.3
     - 0
   * - ``cgf_rxa_unpack`` (``make pnr-rxa_unpack``)
     - 36,420
     - +576
     - +46.1
     - 0
   * - ``cgf_syn_cpar`` (``make pnr-syn_cpar``)
     - 15,503
     - +1,074
     - +46.4
     - 0
   * - ``cgf_syn_irow`` (``make pnr-syn_irow``)
     - 18,788
     - +859
     - +45.7
     - 0
   * - ``cgf_enc_row`` (``make pnr-enc_row``)
     - 13,818
     - +1,856
     - +32.5
     - 0

The worst setup path of ``cgf_rxa_unpack`` runs from the port ``rxa_shift_s3`` into the info
word flops ``rxa_info_data``, and that of ``cgf_syn_irow`` from the port ``syn_info_col_s1``
into ``syn_sum_first_s2``. The hold figure of ``cgf_rxa_fas`` (+18.3 ps, window flop to window
flop) is under the 20 ps repair margin and above the 0 ps target.

Three runs of the same session did not finish. ``make pnr-syn_par`` (43,165 cells) stopped in
the router at its 14 GB limit (13.6 GB peak). ``make pnr-txf`` was killed by the machine's
out-of-memory killer in the router's first pass (12.2 GB, beside two other layouts), so its row
above, with the earlier SDC, stands. ``make pnr-buf-small`` stopped in detailed placement
(DPL-0036, cells it could not legalize) after 52 minutes. ``make pnr-pm`` was not run again.
``cgf_txf`` and ``cgf_regen_link`` were routed later with the current SDC (see "Layouts with
the split port budgets"). ``make pnr`` leaves out ``pnr-syn_par`` and
``pnr-buf-small``.

Not yet run
-----------

With the current SDC, ``cgf_rxa_unpack``, ``cgf_rxa_fas``, ``cgf_syn_cpar``, ``cgf_syn_irow``,
the ``cgf_bch`` solver lane and ``cgf_pm`` have no routed result, and their
routed figures are from earlier SDCs (see "Layouts with the split port budgets"). ``cgf_syn_par``
and the reduced ``cgf_buf`` have no routed result at all (see "Layouts of 4784fde with the
current SDC"). ``cgf_syn``, ``cgf_rs`` and ``cgf_buf`` have not been synthesized on their current
RTL, and ``cgf_itr_flip``, the own logic of ``cgf_itr`` and the terminal top have not been timed
with the current port budgets. ``cgf_itr`` is timed in its three parts but has no flat netlist.
The record macro ports of ``cgf_rvt`` (-25.0 ps of hold before placement on a read address) have not been through layout,
because the reduced build keeps its records in flops. The gate-level checks (``make gls-csr``,
``make gls-regen_link``, ``make gls-reset-<run>`` and ``make gls-top``) cover the units listed in
their sections, and the others have not been run.
