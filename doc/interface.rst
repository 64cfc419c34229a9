Interface
=========

This page gives everything that can be seen at the ports of the two tops and on the streams between units. Names of constants refer to the localparam include files in ``rtl/include`` (``cgf_gf.vh``, ``cgf_code.vh``, ``cgf_frame.vh``, ``cgf_sched.vh``). Bit 511 of a word is transmitted first, and byte 0 of a word is bits 511:504. A GF(2^10) element is a 10-bit vector in the polynomial basis of x^10+x^3+1, bit i being the coefficient of alpha^i. A syndrome word is 30 bits wide and holds {S5, S3, S1}, with S1 in bits 9:0.

Both tops have the APB4 register port. The terminal top ``cgf_term_top`` has line and client ports, and the regenerator top ``cgf_regen_top`` has line ports only.

Clock and resets
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz in the reference flow.
   * - ``rst_n``
     - in
     - 1
     - Datapath reset, active low. It is synchronized and sequenced by ``cgf_csr`` (see "Resets" under "Registers (APB4)").

From cycle 1 after ``rst_n`` falls until cycle 2 after it rises, ``s_axis_tready``, ``tx_line_valid`` and ``m_axis_tvalid`` are low and ``rx_line_valid`` and ``tx_line_req`` are ignored. Only cycle 0 still belongs to the run that the reset ends. The first line word accepted after reset is the one that arrives in the first cycle in which the datapath is out of reset, cycle 2 after ``rst_n`` rises. That word and the following ones start the aligner's hunt.

Line receive
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_line_valid``
     - in
     - 1
     - A line word is present. There is no backpressure.
   * - ``rx_line_data``
     - in
     - 512
     - Raw, unaligned, scrambled line bits. Bit 511 arrived first.

The gearbox envelope is 255 words in every 374 cycles. The 119 empty cycles of a period are placed once per run (spread, bunched or seeded random) and the placement repeats in every period. A word can move by at most ``CGF_JITTER`` cycles from that placement.

Line transmit
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tx_line_req``
     - in
     - 1
     - The TX gearbox asks for one line word.
   * - ``tx_line_valid``
     - out
     - 1
     - High exactly ``CGF_D_TX`` cycles after each accepted request, never otherwise.
   * - ``tx_line_data``
     - out
     - 512
     - Framed, encoded, scrambled line word, with injected errors.

Requests follow the same envelope as the receive side. The first line word after reset is word 0 of a frame with MFAS 0, so it starts block 0. ``CGF_D_TX`` is 8. A request made while ``rst_n`` is low is ignored, and a request in the first cycle after release is served. A reset in mid-traffic drops the words in flight and the next line word is again word 0 of MFAS 0.

Line word k of a frame holds frame lanes 4k to 4k+3, and frame lane 255r+j is lane j of frame row r. Lanes 0 to 238 of a row carry info words in slot order, four lanes each, and lanes 239 to 254 carry the parity stream. Frame row k of a block (k = 0 to 31, counted from the frame with MFAS[2:0] = 0) takes, in FEC lane 239+j, stream bits 2048m+128j to 2048m+128j+127 of block b, where m = k-18 and b is the current block for k of 18 or more, and m = k+14 and b is the previous block otherwise. Frame rows 0 to 17 of the first block after reset carry zeros there. In RS mode the FEC lanes carry RS parity instead, as given in "Mode control".

The scrambler runs over every bit of the frame except the 48 FAS bits. Its state s[15:0] is 16'hFFFF at the first bit of the MFAS byte. For each bit in transmission order the line bit is the data bit XOR s[15], and then s becomes {s[14:0], s[15]^s[11]^s[2]^s[0]}, the G.709 polynomial x^16+x^12+x^3+x+1 with s[0] the newest bit. The parity stream is computed on the unscrambled bits.

The parity stream of a block is the 30 row parity bits of rows 0 to 985, then the 30 column parity bits of columns 0 to 1022 (row 986 first), then 5,266 zeros. Row and column parity are both sent highest degree first. Information bit q of the block, bit 511-(q mod 512) of its info word q/512, sits at row (q+154)/993 and column (q+154) mod 993.

Client transmit (AXI4-Stream, terminal build)
---------------------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid``
     - in
     - 1
     - Client info word valid.
   * - ``s_axis_tready``
     - out
     - 1
     - Asserted in the cycle of the ``tx_line_req`` whose line word holds the first lane of the next info word.
   * - ``s_axis_tdata``
     - in
     - 512
     - One info word, four information lanes.
   * - ``s_axis_tuser[0]``
     - in
     - 1
     - Frame start. Marks info word 0 of a frame (the word whose first lane is overhead lane 0 of frame row 0).

A frame holds 239 info words, so ``s_axis_tready`` is high in the request cycle of each of the 239 info slots of a frame, except while a frame-start word waits for slot 0. A transfer takes place when both are high. Bytes 0 to 6 of info word 0 of each frame are replaced by FAS and MFAS, and byte 13 by the mode announcement, so the client's values there are not sent.

If ``s_axis_tvalid`` is low in a slot's request cycle, the slot is sent as zeros, frame timing holds and the sticky ``sts_tx_underrun`` is set. A word marked as frame start is always placed in info slot 0. A marked word offered at another slot waits there with ``s_axis_tready`` low, and its slots up to the end of the frame are sent as zeros with ``sts_tx_underrun`` set. An unmarked word offered at slot 0 is taken and discarded, and so is every following unmarked word, one per slot, with the slots sent as zeros, until a marked word arrives. Each discarded word counts in ``sts_tx_discard``. In either case the client is realigned within one frame.

Put another way, ``sts_tx_underrun`` is set by every slot without a transfer, and a discarded word sets only ``sts_tx_discard``. The discard state is entered when slot 0 takes an unmarked word and left when slot 0 takes a marked one. Reset clears it. ``s_axis_tready`` is a combinational function of ``tx_line_req``, ``s_axis_tvalid`` and ``s_axis_tuser[0]`` in the same cycle, which AXI4-Stream allows. The word taken in a request cycle has its first lane in the line word that leaves ``CGF_D_TX`` cycles later, so the payload to line word latency is 8 cycles for every word.

Client receive (AXI4-Stream without TREADY, terminal build)
-----------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tvalid``
     - out
     - 1
     - One corrected info word, exactly ``CGF_D_RX`` cycles after the ``rx_line_valid`` cycle of the line word that held its first lane (see below for a bit offset).
   * - ``m_axis_tdata``
     - out
     - 512
     - The info word with the block's flips applied.
   * - ``m_axis_tuser[0]``
     - out
     - 1
     - Frame start: info word 0 of a frame.
   * - ``m_axis_tuser[1]``
     - out
     - 1
     - Not corrected. In super-FEC mode the word's block was not decoded (out of frame, slip, incomplete or cut) or stayed uncorrectable after seven iterations. In RS mode one of the word's lanes is in a frame row that holds an uncorrectable codeword or is not RS decoded (see "Mode control").
   * - ``m_axis_tuser[2]``
     - out
     - 1
     - Not in sync: a lane of the word arrived while the aligner was out of frame or out of multiframe (``rxa_info_sync`` of the word low, see "Aligner to buffer and syndrome generator").

The line word that held a lane is counted after alignment. The aligner rebuilds each frame word from the received word that holds its last bit and the one before. At bit offset 0 the two are the same word. At any other offset the reference is the received word that completes the aligned word holding the lane, which is one received word after the one where that lane began. For example, after a receive MFAS jump the 239 words of the frame that brings the fifth MFAS mismatch are in frame but out of multiframe, so they leave with ``m_axis_tuser[2]`` set.

Every line word that arrives carries zero or one info word start. The output carries exactly one word for each start, so the output word count equals the input word count for every block and in every state.

Regenerator top (``cgf_regen_top``)
-----------------------------------

The regenerator has the clock, resets, ``pm_tick``, line receive, APB4 and ``irq`` ports of the terminal top with the same rules, and the ports below in place of the transmit request and the client ports. Its parameter ``CGF_LOF_FRAMES`` (2568 by default) is passed to ``cgf_rxa``, as in the terminal top.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tx_line_valid``
     - out
     - 1
     - High exactly D_REGEN = 5,826 cycles after every ``rx_line_valid`` cycle that the datapath took, never otherwise. A word taken in cycle t is dropped when the first cycle the ports stop is after t and no later than t + D_REGEN. That is cycle 1 after a fall of ``rst_n`` alone, and the cycle of the fall itself when ``rst_n`` and ``presetn`` fall together.
   * - ``tx_line_data``
     - out
     - 512
     - Framed, encoded, scrambled line word, with injected errors. Transmit line word k carries the lanes of aligned receive frame word k.
   * - ``fec_follow``
     - in
     - 1
     - Static. Low: the transmit FEC mode is set by ``FEC_CTRL`` and ``FEC_CMD``. High: it follows the receive mode block by block and byte 13 passes through.

The corrected info words reach the framer at the request of the line slot that holds their first lane, and the framer takes frame word 0 with the MFAS of the receive frame at every readout frame start. The transmitted stream is the one the terminal build would send if its client supplied the corrected info words in slot order, with these differences:

* an info word whose ``buf_out_oof`` is set is sent as all ones (ODU-AIS), with FAS, MFAS and the announcement written as usual;
* with ``fec_follow`` high, byte 13 of info word 0 of each frame is the received byte, 0xFF in an AIS word, and each transmitted block has the mode that its words were received in;
* a readout frame start at which the framer was not at frame word 0 of the same MFAS ends the transmitted frame early (a transmit slip), and the blocks up to the next transmit block start that follows it are sent as after a reset of the transmitter alone. Their super-FEC parity lanes carry zeros, their RS parity lanes carry RS parity, and the block at that block start has zeros in frame rows 0 to 17 in super-FEC mode.

After ``rst_n`` the first transmitted word is frame word 0 of MFAS 0, D_REGEN cycles after the first receive word. ``LOOP_CTRL`` has no effect. ``STATUS.TX_UNDERRUN`` and ``TX_DISCARD`` watch the readout words that feed the framer, and in the regenerator either one moving is a design fault.

Injector controls and datapath status
-------------------------------------

The controls of the error injector and the status of the framer, the aligner and the bounds check are fields of the registers below (``INJ_CTRL``, ``INJ_THR``, ``INJ_MASK0`` to ``INJ_MASK15``, ``INJ_COUNT``, ``STATUS`` and ``TX_DISCARD``). The table gives the signals behind them inside ``cgf_term_top``, which testbenches can follow through the hierarchy. Each control takes a written value from the second cycle after the access cycle and is sampled every cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cfg_inj_rand_en``
     - in
     - 1
     - Enables random injection.
   * - ``cfg_inj_rand_thr``
     - in
     - 16
     - A line word gets one flipped bit when the first draw of the injector's LFSR is below this value. The second draw gives the bit position.
   * - ``cfg_inj_mask_en``
     - in
     - 1
     - Enables directed injection.
   * - ``cfg_inj_mask_mfas``
     - in
     - 8
     - The frame (by its MFAS) that gets the mask.
   * - ``cfg_inj_mask_word``
     - in
     - 8
     - The word of that frame (0 to 254) that gets the mask.
   * - ``cfg_inj_mask``
     - in
     - 512
     - XORed into that line word after scrambling.
   * - ``sts_inj_count``
     - out
     - 32
     - Bits flipped by the injector since reset, wrapping.
   * - ``sts_tx_underrun``
     - out
     - 1
     - Sticky, cleared by reset.
   * - ``sts_tx_discard``
     - out
     - 16
     - Client words discarded for realignment, saturating.
   * - ``sts_oof``
     - out
     - 1
     - Aligner out of frame.
   * - ``sts_lof``
     - out
     - 1
     - Loss of frame.
   * - ``sts_oom``
     - out
     - 1
     - Out of multiframe.
   * - ``sts_flip_oob``
     - out
     - 1
     - A flip outside the array reached the bounds check of ``cgf_rvt`` and was dropped. Sticky, cleared by ``rst_n``.

The injector's LFSR is reset to 16'hACE1 and steps 32 times for every line word, each step being s = {s[14:0], s[15]^s[13]^s[12]^s[10]}. The state after the first 16 steps is compared with ``cfg_inj_rand_thr`` and bits 8:0 of the state after all 32 give the position, as the index into ``tx_line_data``. With a random hit and the mask on the same word, the two patterns are XORed, and ``sts_inj_count`` adds the bits that actually changed. The injector controls are used in the fourth cycle after the word's ``tx_line_req``, and ``sts_inj_count`` includes a word from the cycle in which the word leaves. For example, a threshold of 16'h0900 hits about one word in 28.

Registers (APB4)
----------------

The register file ``cgf_csr`` is an APB4 slave on ``clk``, reset by ``presetn``. It holds the controls of the injector, the loopbacks, the FEC mode requests and the SD and SF thresholds, shows the live status of the datapath, collects interrupt events in sticky bits and reads the monitoring counters latched at the last PM tick. Software sees it through ``sw/cgf_regs.h``, which gives the same offsets and fields as the tables below.

.. list-table:: APB4 and interrupt ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``presetn``
     - in
     - 1
     - Register reset, active low. It is synchronized and sequenced like ``rst_n`` (see "Resets" below).
   * - ``psel``
     - in
     - 1
     - Select.
   * - ``penable``
     - in
     - 1
     - Access phase.
   * - ``paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwrite``
     - in
     - 1
     - Write.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write byte lanes, bit n for ``pwdata[8n+7:8n]``.
   * - ``pprot``
     - in
     - 3
     - Ignored. Every access is allowed whatever its protection type.
   * - ``prdata``
     - out
     - 32
     - Read data, valid in the access cycle with ``pready`` high.
   * - ``pready``
     - out
     - 1
     - High in every cycle in which the register side is out of reset.
   * - ``pslverr``
     - out
     - 1
     - Error response, only in the access cycle with ``pready`` high.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high.

Transfers
~~~~~~~~~

Out of reset every transfer completes with no wait state, in its first access cycle. A write takes effect at the end of that cycle, and a read returns the value the register holds in that cycle. A byte lane whose ``pstrb`` bit is low keeps its old value, and this applies to the write-1-to-clear and command bits as well. ``pstrb`` must be zero on a read.

``pslverr`` is raised, and the transfer has no effect, in these cases:

* the address is not in the map (the read data is then zero);
* a write to a read-only register (``ID``, ``STATUS`` and every counter);
* a write of ``FEC_CMD`` with ``COMMIT`` set while the register side does not sample the datapath (see "Resets") or while ``FEC_CTRL.LEAD`` is outside 32 to 62.

Register map
~~~~~~~~~~~~

Every register is 32 bits wide. Bits not listed read as zero and ignore writes. Access RW is read and write, RO is read only, W1C is write 1 to clear, and WO reads as zero.

.. list-table::
   :header-rows: 1
   :widths: 9 15 7 12 57

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43474601
     - 31:8 ``CGF`` in ASCII, 7:0 register map version 1.
   * - 0x004
     - ``SCRATCH``
     - RW
     - 0
     - 31:0 free for software.
   * - 0x008
     - ``FEC_CTRL``
     - RW
     - 0x00002000
     - 0 ``MODE``, the mode requested by the next commit (0 super-FEC, 1 RS). 13:8 ``LEAD``, the switch lead in blocks (32 to 62). 16 ``BYPASS``, the decoder bypass request (kept by a register reset, see below).
   * - 0x00C
     - ``FEC_CMD``
     - WO
     - 0
     - 0 ``COMMIT``. Writing 1 commits ``MODE`` and ``LEAD`` to the transmitter.
   * - 0x010
     - ``LOOP_CTRL``
     - RW
     - 0
     - 0 ``LINE``, line loopback. 1 ``CLIENT``, client loopback.
   * - 0x014
     - ``INJ_CTRL``
     - RW
     - 0
     - 0 ``RAND_EN``. 1 ``MASK_EN``. 23:16 ``MASK_MFAS``. 31:24 ``MASK_WORD``.
   * - 0x018
     - ``INJ_THR``
     - RW
     - 0
     - 15:0 ``RAND_THR``.
   * - 0x01C
     - ``INJ_COUNT``
     - RO
     - 0
     - 31:0 bits flipped by the injector since the datapath reset, wrapping.
   * - 0x020
     - ``SD_THR``
     - RW
     - 0x00418937
     - Signal degrade threshold T, a BER of T / 2^32 (1.0e-3 at reset).
       It drives ``csr_pm_sd_thr`` of the monitoring section.
   * - 0x024
     - ``SF_THR``
     - RW
     - 0x00C49BA5
     - Signal fail threshold in the same format (3.0e-3 at reset).
   * - 0x040 to 0x07C
     - ``INJ_MASK0`` to ``INJ_MASK15``
     - RW
     - 0
     - ``INJ_MASKn`` holds bits 511-32n down to 480-32n of the injector mask, so bit 31 of ``INJ_MASK0`` is the first bit sent.
   * - 0x080
     - ``STATUS``
     - RO
     - live
     - 0 ``OOF``. 1 ``LOF``. 2 ``OOM``. 3 ``SD``. 4 ``SF``. 5 ``TX_UNDERRUN`` (the framer's flag, set since the datapath reset). 6 ``FLIP_OOB`` (likewise). 8 ``MODE_TX``, the active transmit mode. 9 ``MODE_RX``, the active receive mode. 10 ``PENDING``, a committed change not yet switched by the transmitter. A field shows a change of its datapath status from the cycle after it, so ``OOF``, ``LOF`` and ``OOM`` change ``CGF_RXA_LAT`` + 1 cycles after the line word that caused the change.
   * - 0x084
     - ``TX_DISCARD``
     - RO
     - 0
     - 15:0 client words discarded for realignment since the datapath reset, saturating.
   * - 0x088
     - ``RS_CORR``
     - RO
     - 0
     - 31:0 RS codewords corrected since the datapath reset, wrapping.
   * - 0x08C
     - ``RS_UNCORR``
     - RO
     - 0
     - 31:0 RS codewords uncorrectable since the datapath reset, wrapping.
   * - 0x090
     - ``INT_STATUS``
     - W1C
     - 0
     - Sticky event bits, listed in the interrupt table below.
   * - 0x094
     - ``INT_ENABLE``
     - RW
     - 0
     - One enable per ``INT_STATUS`` bit, in the same position.
   * - 0x100 to 0x11C
     - ``PM_ONES`` to ``PM_RS_ROWS``
     - RO
     - 0
     - The eight ``pm_lat_*`` counters latched at the last PM tick, in the order of the monitoring section.

Interrupts
~~~~~~~~~~

Each ``INT_STATUS`` bit is set by its event and stays set until software writes 1 to it. ``irq`` is high in the cycle after any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``, and low in the cycle after there is none. An event in the same cycle as a write of 1 to its bit wins, so the bit stays set. Events are taken only while neither reset is held (see the reset rules).

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Bit
     - Name
     - Set by
   * - 0
     - ``OOF``
     - ``STATUS.OOF`` going from 0 to 1.
   * - 1
     - ``LOF``
     - ``STATUS.LOF`` going from 0 to 1.
   * - 2
     - ``OOM``
     - ``STATUS.OOM`` going from 0 to 1.
   * - 3
     - ``UNCORR``
     - A decoded super-FEC block that stays uncorrectable or was cut, when its last compare has been sent (``buf_pm_done`` with ``buf_pm_done_decoded`` and ``buf_pm_done_uncorr`` high, 1,152 cycles after the block's info word 1911 leaves, four cycles before its counts reach the PM counters). RS blocks never set it.
   * - 4
     - ``SD``
     - ``STATUS.SD`` going from 0 to 1.
   * - 5
     - ``SF``
     - ``STATUS.SF`` going from 0 to 1.
   * - 6
     - ``TX_UNDERRUN``
     - Every transmit info slot that passes without a client transfer.
   * - 7
     - ``TX_DISCARD``
     - Every change of ``TX_DISCARD``.
   * - 8
     - ``FLIP_OOB``
     - ``STATUS.FLIP_OOB`` going from 0 to 1.
   * - 9
     - ``MODE_TX``
     - Every change of ``STATUS.MODE_TX``.
   * - 10
     - ``MODE_RX``
     - Every change of ``STATUS.MODE_RX``.
   * - 11
     - ``RS_UNCORR``
     - Every change of ``RS_UNCORR``.
   * - 12
     - ``PM_TICK``
     - Every ``pm_lat_valid``, when the counters of the interval that ``pm_tick`` closed are in place.

Note that ``STATUS.FLIP_OOB`` stays high until the next datapath reset, so bit 8 is set once per datapath reset. Every other source can set its bit again after software clears it.

A level source sets its bit in the cycle after its status rises, and an event source in the cycle after its event. For example, ``INT_STATUS.LOF`` is set in the cycle after ``sts_lof`` rises, and with ``INT_ENABLE.LOF`` set ``irq`` goes high one cycle later. LOF needs ``CGF_LOF_FRAMES`` frames out of frame in a row (2,568 by default), so a testbench can build ``cgf_term_top`` with a smaller value of that parameter to reach it in a short run.

Loopbacks
~~~~~~~~~

``LOOP_CTRL.LINE`` feeds the transmit line words into the receive path in the cycle they leave, with ``tx_line_valid`` as their valid, so the receive side runs on the transmit schedule. ``tx_line_valid`` and ``tx_line_data`` are still driven as usual and ``rx_line_valid`` and ``rx_line_data`` are ignored.

``LOOP_CTRL.CLIENT`` feeds the corrected receive words, with their frame-start flag, into the transmit client input through a FIFO of 512 words. ``m_axis_*`` is still driven as usual, ``s_axis_tready`` is low and ``s_axis_*`` is ignored. The framer takes the looped words on its own schedule, and its frame-start rule realigns them within one frame. It can take a looped word from the third cycle after the word leaves ``m_axis``. The receive and transmit sides run at one rate, so the FIFO fill stays within one frame of words plus the gearbox jitter. A word that finds the FIFO full is dropped. Clearing ``CLIENT`` empties the FIFO.

Both loopbacks take effect with the register write and can be set together.

Resets
~~~~~~

``rst_n`` resets the datapath and ``presetn`` the register side. Each request goes through a two-flop synchronizer, and the reset behind it is asserted one cycle after the synchronized request. The register side holds what it samples from the datapath, and the datapath holds the controls it takes from the registers, from the synchronized request until two cycles after the release. The datapath reset is therefore released at edge 2 after ``rst_n`` rises and asserted at edge 2 after it falls.

We count clock edges from the first rising edge after the reset input changes, and cycle n is the cycle that follows edge n.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Effect
   * - 0 after ``rst_n`` falls
     - The line and client ports still work.
   * - 1 after ``rst_n`` falls
     - ``s_axis_tready``, ``tx_line_valid`` and ``m_axis_tvalid`` are low, and ``rx_line_valid`` and ``tx_line_req`` are ignored, until the release. The register side stops sampling the datapath.
   * - 2 after ``rst_n`` falls
     - The datapath is in reset.
   * - 2 after ``rst_n`` rises
     - The datapath is out of reset and its ports work again. A line word or request in this cycle is taken.
   * - 5 after ``rst_n`` rises
     - ``STATUS`` shows the datapath's samples again.
   * - 1 after ``presetn`` falls
     - ``pready`` is low until the release, and the datapath stops taking the register controls.
   * - 2 after ``presetn`` falls
     - The register side is in reset.
   * - 2 after ``presetn`` rises
     - The register side is out of reset and ``pready`` is high. A transfer whose access phase started earlier completes in this cycle.
   * - 5 after ``presetn`` rises
     - The datapath takes the register controls again.

A register reset alone returns every register to its reset value, except ``FEC_CTRL.BYPASS``, which is kept like the active mode and bypass. Traffic continues, with the old controls up to cycle 5 and the reset values from then on (for example, the injector stops). A datapath reset alone keeps every register. From cycle 1 after ``rst_n`` falls to cycle 3 after it rises, no event is taken and a commit is refused with ``pslverr``. ``STATUS`` keeps its last values from cycle 1 after the fall to cycle 4 after the rise. The counter registers are read straight from the datapath, so they show its reset values while it is in reset. When sampling resumes, the status is compared with the values from before the reset, so a datapath reset taken in frame sets ``INT_STATUS.OOF`` and ``OOM``. The samples start from the datapath's own reset values after both resets, so power-up sets no bit.

The active transmit and receive modes, the active bypass and ``FEC_CTRL.BYPASS`` are cleared only when ``rst_n`` and ``presetn`` are low at the same time. That reset is asserted asynchronously and released at edge 2 after the first of the two inputs rises. The two sequences above also start from reset then, so the datapath and the register side are in reset and their ports are low from the fall itself, and the words in flight are lost. Each side leaves reset in cycle 2 after its own input rises, so when both inputs rise together ``pready`` is high and the ports work in cycle 2. At power-up both resets must be held low together for at least three clocks.

Mode control
------------

The FEC mode and bypass controls are driven by the register file from ``FEC_CTRL`` and ``FEC_CMD``, and their status is shown in ``STATUS``, ``RS_CORR`` and ``RS_UNCORR``. The signals below are internal to ``cgf_term_top``. A commit reaches ``cfg_fec_commit`` in the cycle after its access cycle, with the committed ``MODE`` and ``LEAD`` on ``cfg_fec_mode`` and ``cfg_fec_lead``, and ``cfg_fec_bypass`` follows ``FEC_CTRL.BYPASS`` from the cycle after the access cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_fec_mode``
     - in
     - 1
     - Mode of a change request, 0 super-FEC, 1 RS. Sampled with ``cfg_fec_commit``.
   * - ``cfg_fec_lead``
     - in
     - 6
     - Lead L of a change request in blocks, 32 to 62. Sampled with ``cfg_fec_commit``.
   * - ``cfg_fec_commit``
     - in
     - 1
     - One-cycle pulse that requests a change.
   * - ``cfg_fec_bypass``
     - in
     - 1
     - Decoder bypass, registered by the aligner and taken at every receive block start from the cycle before.
   * - ``sts_fec_mode_tx``
     - out
     - 1
     - Mode of the block the transmitter is sending.
   * - ``sts_fec_mode_rx``
     - out
     - 1
     - Mode of the block the receiver is taking in.
   * - ``sts_fec_pending``
     - out
     - 1
     - A change request is taken and its switch block has not started yet.
   * - ``sts_rs_corrected``
     - out
     - 32
     - RS codewords corrected (1 to 8 symbol errors), wrapping.
   * - ``sts_rs_uncorrectable``
     - out
     - 32
     - RS codewords uncorrectable, including 16 for each of the 18 frame rows after a change to RS, wrapping.

The transmit block start is the cycle of the ``tx_line_req`` for line word 0 of a frame with MFAS[2:0] = 0. A commit in cycle c is ignored when ``sts_fec_pending`` is high in cycle c, or when ``cfg_fec_lead`` is below 32 or is 63. Otherwise ``sts_fec_pending`` is high from cycle c+1, and the first transmit block start in cycle c+1 or later takes the request. That block carries the requested mode with d = L in byte 13 of info word 0 of all its frames, and each following block carries d one lower, down to 1. The next block is the switch block. Its block start sets ``sts_fec_mode_tx`` to the new mode and clears ``sts_fec_pending`` in the next cycle. From the switch block on, every frame carries the active mode with d = 63. A commit whose mode is the active one goes through the same steps and changes nothing at the switch block.

The FEC lanes of frame row k of a transmitted block (k = 0 to 31) are filled by the block's mode and the mode of the block before it.

.. list-table::
   :header-rows: 1

   * - Block
     - Block before
     - Frame rows 0 to 17
     - Frame rows 18 to 31
   * - super-FEC
     - super-FEC
     - Previous block's parity stream
     - Own parity stream
   * - super-FEC
     - RS, or none after reset
     - Zeros
     - Own parity stream
   * - RS
     - super-FEC
     - Previous block's parity stream
     - RS parity of the frame row
   * - RS
     - RS, or none after reset
     - RS parity of the frame row
     - RS parity of the frame row

The encoder computes the super-FEC parity of every block in both modes, and the framer reads the parity ring exactly as in super-FEC mode, so ``CGF_D_TX`` and the ring timing do not depend on the mode. RS parity lanes are the 16 parity symbols of the frame row's codewords, FEC lane j holding symbol 239+j of codeword b in its byte b.

The receive block start is the ``rxa_info_valid`` cycle of info word 0 of a block (``rxa_info_index`` 0) at the aligner output, ``CGF_RXA_LAT`` cycles after the line word that holds it. The receiver reads byte 13 of each info word 0 of a frame (index 0, 239, 478 and so on to 1673) that has ``rxa_info_sync`` high, and votes when the word with index 1673 arrives. Bytes of frames that are out of frame or out of multiframe do not count. The vote agrees when at least 5 of the block's 8 bytes are equal, with bits 7:6 of 0 or 1 and bits 5:0 (d) from 1 to 63, and it is applied in the cycle after the word with index 1673. With d from 1 to 62 the switch is scheduled d receive block starts later and replaces any earlier schedule. With d = 63 and a mode other than the active receive mode, the switch is scheduled one receive block start later and replaces any earlier schedule. With d = 63 and the active mode, any schedule is dropped. At the scheduled block start the mode changes, and ``sts_fec_mode_rx`` shows it in the next cycle. When the cycle of the vote is also a receive block start, that block start acts first. A switch due there takes place and the block start does not count towards the new schedule. A d = 63 vote behaves like a d = 1 vote here, and it compares its mode with the mode set at that block start. The aligner registers ``cfg_fec_bypass``, and every receive block start takes its value from the cycle before, so the block that starts then is decoded with the setting of that cycle. The mode and bypass of a block apply to every one of its info words on ``m_axis``.

In RS mode the words of a block leave at ``CGF_D_RX`` like in super-FEC mode, with the RS corrections of their frame rows XORed in. ``m_axis_tuser[1]`` is set for a word of an RS block when one of its lanes is in a frame row that is not RS decoded (frame rows 0 to 17 of the first RS block after super-FEC, a frame row with a lane out of frame or out of multiframe, or a word whose block record was lost) or holds an uncorrectable codeword. The lanes of a frame row whose record was lost get no correction, because a record is used only once after it was written. In bypass no correction is applied in either mode, and ``m_axis_tuser[1]`` and the counters are as without bypass. The counts of ``RS_CORR`` and ``RS_UNCORR`` for a frame row are added before the first word of that frame row leaves on ``m_axis``, and the monitoring counts after its last word (see "RS frame rows").

The active modes and bypass sit in flops that are reset only when both resets are asserted together. Either reset alone keeps them. A datapath reset drops a pending request and a scheduled switch.

The receiver's previous block mode is kept in the same way, and a datapath reset also holds it until the first receive block start in frame and in multiframe. The aligner takes the first line word after the reset as word 0 of a block (see "Aligner to buffer and syndrome generator"), but that word is not a block boundary on the line. The words of a block cut by the reset therefore keep the previous mode of that block. For example, after ``rst_n`` alone in the first RS block, the frame rows 0 to 17 of that block that are found again are still not RS decoded. Their words are flagged and each such row counts 16 uncorrectable codewords. The next block start in frame then gives an RS block after an RS block.

Monitoring (cgf_pm)
-------------------

``cgf_pm`` counts what the decoders corrected and latches the counts of each PM interval, which ends at every ``pm_tick``. It sits on ``clk`` and is reset by the datapath reset. The register file reads the latched values and the SD and SF states, and drives the two thresholds.

A super-FEC block is counted once its last code bit has been compared, 1,156 cycles after its info word 1911 leaves on ``m_axis``. We count a flip of a received 1 as a corrected one and a flip of a received 0 as a corrected zero, over every code bit of the block (information, row parity and column parity). The received value is the bit after descrambling. Only decoded blocks are counted. A decoded block that stays uncorrectable or was cut is counted as decoded and as uncorrectable, and its flips count like any others, because they are applied to the output. In RS mode every frame row of an RS block that arrived in frame adds its corrected bits, split the same way, its corrected symbols and its corrected and uncorrectable codewords, once the readout has passed the row (see "RS frame rows").

.. list-table:: Ports towards the top and the register file
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``pm_tick``
     - in
     - 1
     - Top-level input. A one-cycle pulse ends the PM interval. Pulses must be at least 4 cycles apart, and a pulse while the datapath is in reset is ignored.
   * - ``csr_pm_sd_thr``
     - in
     - 32
     - SD threshold T, a BER of T / 2^32. Reset value of ``SD_THR`` 0x00418937 (1.0e-3).
   * - ``csr_pm_sf_thr``
     - in
     - 32
     - SF threshold, same format. Reset value of ``SF_THR`` 0x00C49BA5 (3.0e-3).
   * - ``pm_lat_valid``
     - out
     - 1
     - One-cycle pulse two cycles after ``pm_tick``. The latched counters and ``pm_sd`` and ``pm_sf`` all hold the results of the interval that the tick closed.
   * - ``pm_lat_ones``
     - out
     - 32
     - Corrected ones.
   * - ``pm_lat_zeros``
     - out
     - 32
     - Corrected zeros.
   * - ``pm_lat_blocks``
     - out
     - 32
     - Decoded super-FEC blocks.
   * - ``pm_lat_uncorr``
     - out
     - 32
     - Decoded super-FEC blocks that stayed uncorrectable or were cut.
   * - ``pm_lat_rs_symbols``
     - out
     - 32
     - Corrected RS symbols.
   * - ``pm_lat_rs_corr``
     - out
     - 32
     - RS codewords with 1 to 8 corrected symbols.
   * - ``pm_lat_rs_uncorr``
     - out
     - 32
     - Uncorrectable RS codewords, with 16 for each of frame rows 0 to 17 of the first RS block after super-FEC.
   * - ``pm_lat_rs_rows``
     - out
     - 32
     - RS-decoded frame rows (16 codewords each).
   * - ``pm_sd``
     - out
     - 1
     - Signal degrade state.
   * - ``pm_sf``
     - out
     - 1
     - Signal fail state.

Every latched counter saturates at 2^32 - 1 within an interval and starts again from zero in the next one. The register file maps them to ``PM_ONES`` (0x100), ``PM_ZEROS`` (0x104), ``PM_BLOCKS`` (0x108), ``PM_UNCORR`` (0x10C), ``PM_RS_SYMBOLS`` (0x110), ``PM_RS_CORR`` (0x114), ``PM_RS_UNCORR`` (0x118) and ``PM_RS_ROWS`` (0x11C). After a datapath reset the latched counters are zero and SD and SF are clear.

Tick rule
~~~~~~~~~

An event is the cycle in which a block result (``pm_blk_valid``, see "Buffer to monitoring") or an RS frame row (``rs_pm_valid``, see "RS frame rows") reaches the counters. An event in the cycle of ``pm_tick`` belongs to the interval that the tick closes. The counters visible on ``pm_lat_*`` change in the cycle after the tick, and an event in that cycle is the first one of the new interval.

SD and SF
~~~~~~~~~

At every tick we estimate the pre-FEC BER of the interval as C / W, where C is the corrected ones plus zeros and W the received code bits: 1,039,214 for each decoded block and 32,640 for each RS-decoded frame row. To avoid a divider, an interval is over a threshold T when 2^32 x C >= T x W, computed exactly in 72 bits (C and W do not saturate at 32 bits for this purpose). Each event adds the threshold in force at that event times its code bits, so a threshold written inside an interval applies from the next event, and T x W is the case of a threshold that does not change. The threshold in force is the value of ``csr_pm_sd_thr`` or ``csr_pm_sf_thr`` two cycles before a block result and one cycle before an RS frame row. An interval with no decoded block and no RS-decoded frame row changes nothing.

.. list-table::
   :header-rows: 1

   * - State
     - Declared
     - Cleared
   * - SD
     - At the end of an interval over ``csr_pm_sd_thr``.
     - At the end of the third interval in a row that is not over it.
   * - SF
     - At the end of an interval over ``csr_pm_sf_thr``.
     - At the end of the third interval in a row that is not over it.

For example, with SD at 1.0e-3 an interval of 100 decoded blocks (W = 103,921,400) declares SD when it has 103,922 or more corrected bits. A threshold of 0 declares on every interval with a decoded block or RS-decoded frame row.

RS frame rows
~~~~~~~~~~~~~

In RS mode the buffer gives ``cgf_pm`` the RS correction mask of every word it reads out, next to the received word on ``buf_pm_info_data``, and the counts of each frame row's record with the word that holds the row's lane 238. Info word i holds lanes 4i to 4i+3 of its block, and lane n of the block is lane n mod 239 of frame row n div 239. The signals below come with ``buf_pm_info_valid`` and are taken only in its cycles.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``buf_pm_rs_mask``
     - 512
     - The RS corrections of the word, lane 0 in bits 511:384. They are the bits XORed into the word at the output, or that would be in bypass. Zero for a word of a super-FEC block, and zero in the lanes of a row whose record was not written since the readout last fetched it.
   * - ``buf_pm_rs_split``
     - 3
     - Lanes of the word in its first frame row, 1 to 4. The other lanes are in the next row.
   * - ``buf_pm_rs_start``
     - 1
     - The word does not continue the row that the previous word ended in (the same slot tag and frame row). The row sum starts again from this word.
   * - ``buf_pm_rs_end``
     - 1
     - The word holds lane 238 of its first row (info words 59, 119, 179 and 238 of each frame). ``buf_pm_rs_split`` is 4 when this is low.
   * - ``buf_pm_rs_row``
     - 1
     - With ``buf_pm_rs_end``, the first row is counted: its block is in RS mode and its record came with ``rs_rec_dec`` high. A record is taken once, by the first word that ends the row after the readout fetched it.
   * - ``buf_pm_rs_row_dec``
     - 1
     - The row was RS decoded. Low only for frame rows 0 to 17 of the first RS block after super-FEC.
   * - ``buf_pm_rs_symbols``, ``buf_pm_rs_corr``, ``buf_pm_rs_uncorr``
     - 8, 5, 5
     - ``rs_rec_symbols``, ``rs_rec_corr_cws`` and ``rs_rec_uncorr_cws`` of the row. For a row that was not RS decoded they are 0, 0 and 16.
   * - ``buf_pm_rs_fec_ones``, ``buf_pm_rs_fec_zeros``
     - 11, 11
     - ``rs_rec_fec_ones`` and ``rs_rec_fec_zeros`` of the row, or 0 when it was not RS decoded.

``cgf_pm`` counts per lane popcount(data & mask) as corrected ones and popcount(~data & mask) as corrected zeros. The lanes of a row are summed from the last word with ``buf_pm_rs_start`` or from the split word where the row begins, whichever is later, up to the word with ``buf_pm_rs_end``. Lanes after the split of that word start the next row. The event of a counted row is held for one cycle, exactly 5 cycles after the ``buf_pm_info_valid`` of its end word (4 cycles after that word's ``buf_out_valid``), in these hierarchical names inside ``cgf_pm``.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Description
   * - ``rs_pm_valid``
     - 1
     - One counted frame row, at most one per cycle.
   * - ``rs_pm_dec``
     - 1
     - ``buf_pm_rs_row_dec`` of the row. Only such a row adds to ``pm_lat_rs_rows`` and W and counts as an event for SD and SF.
   * - ``rs_pm_ones``
     - 16
     - Corrected ones of the row's information lanes plus ``buf_pm_rs_fec_ones``.
   * - ``rs_pm_zeros``
     - 16
     - Corrected zeros likewise.
   * - ``rs_pm_symbols``
     - 8
     - Corrected symbols, 0 to 128.
   * - ``rs_pm_corr``
     - 5
     - Codewords with 1 to 8 corrected symbols.
   * - ``rs_pm_uncorr``
     - 5
     - Uncorrectable codewords, 16 for a row that was not RS decoded.

For example, a frame row whose codeword 3 has two symbol errors (two bits received as 1 in lane 17 and one bit received as 0 in lane 240) gives ``rs_pm_ones`` = 2, ``rs_pm_zeros`` = 1, ``rs_pm_symbols`` = 2 and ``rs_pm_corr`` = 1. The bit of lane 240 comes from the record and the two of lane 17 from the readout. A frame row that arrived out of frame gives no event, and neither does a row of a super-FEC block.

Internal streams
----------------

All internal streams are 512-bit words with a valid and no backpressure.

Aligner to buffer and syndrome generator (``cgf_rxa``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``rxa_first``
     - 1
     - Pulses exactly ``CGF_RXA_LAT`` cycles after the ``rx_line_valid`` cycle of a line word that holds the first lane of an info word.
   * - ``rxa_info_valid``
     - 1
     - An info word is complete. Completions come in the order of their ``rxa_first`` pulses, exactly one for each pulse, and at most one per line word, ``CGF_RXA_LAT`` cycles after a line word (see below).
   * - ``rxa_info_data``
     - 512
     - Descrambled info word.
   * - ``rxa_info_index``
     - 11
     - Info word index in its block, 0 to 1911.
   * - ``rxa_info_slot``
     - 2
     - Slot of the word's block, 0 to 2, or 3 (``NO_SLOT``) for a block that was given none (see below).
   * - ``rxa_info_blk``
     - 5
     - MFAS[7:3] of the block.
   * - ``rxa_info_sof``
     - 1
     - Info word 0 of a frame.
   * - ``rxa_info_sync``
     - 1
     - The aligner was in frame and in multiframe for every lane of the word.
   * - ``rxa_par_valid``
     - 1
     - A parity word (four FEC lanes) is complete, ``CGF_RXA_LAT`` cycles after the line word that holds its last lane.
   * - ``rxa_par_data``
     - 512
     - Descrambled parity stream bits, stream bit 512k in bit 511.
   * - ``rxa_par_index``
     - 7
     - Parity stream word k, 0 to 127, of the owning block.
   * - ``rxa_par_slot``
     - 2
     - Slot tag of the owning block: that of the current block for frame rows 18 to 31, and that of the block before it for frame rows 0 to 17, either of them 3 for a block with no slot.
   * - ``rxa_par_sync``
     - 1
     - As ``rxa_info_sync``.
   * - ``rxa_par_last``
     - 1
     - This parity word is word 117, so its line word is the owning block's last input word.
   * - ``rxa_info_rs``
     - 1
     - With ``rxa_info_valid``, the word's block is in RS mode (see "Mode control").
   * - ``rxa_info_prev_rs``
     - 1
     - With ``rxa_info_valid``, the block before the word's block was in RS mode. Like the active mode, it is kept through a datapath reset alone and cleared by both resets together. After a datapath reset it moves only from the first block start whose info word 0 has ``rxa_info_sync`` high.
   * - ``rxa_info_bypass``
     - 1
     - With ``rxa_info_valid``, the word's block is decoded in bypass.

The aligner joins each line word with the previous one and looks for FAS at 512 shifts. Shift o means that the frame starts o bits before the first bit of the current line word, so shift 0 is a frame that starts on a word boundary. The aligned word at shift o is bits 511+o down to o of the 1024-bit pair {previous word, current word}, and a frame found at shift o has its frame word 0 in the current line word. The first line word after reset has no previous word, so only shift 0 can match in it.

The frame state works on line words as follows.

.. list-table::
   :header-rows: 1

   * - State
     - Line word
     - Next
   * - Hunt
     - FAS at one or more shifts
     - The lowest shift is taken, this line word becomes frame word 0, presync.
   * - Presync
     - Frame word 0 (one frame after the hit)
     - Sync if FAS is exact at the same shift, otherwise hunt from the next line word.
   * - Sync
     - Frame word 0
     - A FAS with more than ``CGF_FAS_TOL`` (2) of its 48 bits wrong at the current shift is errored, and any other FAS clears the count. The fifth errored FAS in a row gives hunt.

Only sync tolerates wrong bits, and hunt and presync need an exact FAS. For example, in sync four FAS with three wrong bits each, then one with two, then four more with three keep the frame, and one more errored FAS after them gives hunt.

The frame word counter counts line words modulo 255 in every state, so while hunting it keeps the last frame position. After reset the first line word accepted is frame word 0 at shift 0. A hunt hit restarts the counter at frame word 0. When that hit is at a different shift or frame position, we call it a frame slip. ``sts_oof`` is high whenever the state is not sync.

The descrambler restarts at every frame word 0. The multiframe logic reads MFAS (byte 6 of frame word 0, after descrambling) at every frame word 0 whose state after the word is sync, the frame word 0 where presync becomes sync included. Out of multiframe, the aligner goes in multiframe when an MFAS equals the previous one plus one (modulo 256). In multiframe, the MFAS count advances by one per frame whatever is received, and five received values in a row that differ from it give out of multiframe. Any state other than sync forces out of multiframe. ``sts_oom`` is high out of multiframe. The block number, the frame of the block (MFAS[2:0]) and the parity stream index are taken from the MFAS count. Out of multiframe the count follows the received MFAS while in sync and counts on by one per frame otherwise. The frame that brings the fifth mismatch is already out of multiframe, so its count is the received MFAS.

``sts_lof`` rises when the aligner has been out of frame at ``CGF_LOF_FRAMES`` frame word 0 events in a row, and falls when it has been in sync at as many in a row. ``CGF_LOF_FRAMES`` is a parameter of ``cgf_rxa``, 2568 by default (about 3 ms). After reset ``sts_oof`` and ``sts_oom`` are high, ``sts_lof`` is low and the MFAS count is 255 so that the first frame is MFAS 0.

Block slots are given at block starts, frame word 0 of every frame whose MFAS count (in every state) has bits 2:0 at 0. The aligner counts every line word it takes, in every state, and a block start asks for the slot after the last one given. It gets that slot when at least ``CGF_SLOT_FREE_WORDS`` (6,000) line words lie between the two block starts' line words, or when the slot was not given since reset, and the slot then becomes the last one given. Otherwise the block gets no slot and the last one given stays as it was. Its info words and the parity words of its frame rows 18 to 31 carry tag 3, and so do the parity words of frame rows 0 to 17 of the next block. After reset the last slot given is 2 and every slot is free, so the first block start gives slot 0, and the block before it counts as having no slot. Because a multiframe holds 32 blocks, the slot is not MFAS[7:3] mod 3 and does not restart at the MFAS wrap (with the first frame after reset at MFAS 0, blocks 30 and 31 get slots 0 and 1, and blocks 0 and 1 of the next multiframe get slots 2 and 0).

Statuses and sync flags change with the events of the line word that caused the change, ``CGF_RXA_LAT`` cycles after it. The sync flag of a line word uses the state after that word, so frame word 0 of a fifth errored FAS is already out of frame, and frame word 0 where presync becomes sync is in frame.

Info words are normally complete in the line word that holds their last lane. A frame slip can leave an info word open (its first lanes were sent, as in frame words 59 to 62, 123 to 126 and 187 to 190). Frame word 0 of the new frame then completes that word as it is, with its missing lanes zero and its sync flag low, followed by info word 0 of the new frame. Because only one completion leaves per line word, the completions of the new frame trail their last lane by one line word until the first line word that completes nothing (frame word 59). The buffer and the syndrome generator must therefore take completions in order and must not assume that a completion arrives in the cycle of its last lane. Parity words left open by a frame slip are dropped without a completion.

Syndrome generator to scheduler (``cgf_syn``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Column syndromes from the syndrome generator are partial. They cover rows 0 to 985 with row r at degree 985-r, and the scheduler completes them with the column parity updates. Row syndromes are final, row r taking column c at degree 1022-c.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``syn_hand_a``
     - 1
     - One-cycle strobe exactly 3 cycles after the ``rxa_info_valid`` cycle of info word 1911. The scheduler loads columns 0 to 992 of ``syn_col`` and rows 0 to 886 of ``syn_row`` in that cycle.
   * - ``syn_hand_b``
     - 1
     - One-cycle strobe exactly 4 cycles after the ``rxa_par_valid`` cycle of parity word 57 (the last row parity bit). The scheduler loads columns 993 to 1022 of ``syn_col`` and rows 887 to 985 of ``syn_row``.
   * - ``syn_hand_c``
     - 1
     - One-cycle strobe exactly 7 cycles after the ``rxa_par_valid`` cycle of parity word 117 (the last input word). The scheduler loads ``syn_prow`` into rows 986 to 1015. Every column parity update of the block has been issued before it.
   * - ``syn_hand_slot``
     - 2
     - Slot of the handed block, valid with each strobe.
   * - ``syn_hand_ok``
     - 1
     - Valid with each strobe. Every info and parity word of the block so far arrived in sync, in order and with no word missing (see below).
   * - ``syn_col``
     - 1023 x 30
     - Partial column syndromes, column c in bits 30c+29:30c. They are in this order only at the strobes that load them (with ``syn_hand_ok`` high). Between the strobes the information columns are held rotated inside ``cgf_syn``.
   * - ``syn_row``
     - 986 x 30
     - Row syndromes of the information rows, row r in bits 30r+29:30r. Row r is written once its last column has arrived, and it holds the previous block's value before that.
   * - ``syn_prow``
     - 30 x 30
     - Row syndromes of the column parity rows 986 to 1015, row 986+p in bits 30p+29:30p.
   * - ``syn_cpar_valid``
     - 1
     - A column parity update for group g.
   * - ``syn_cpar_group``
     - 6
     - Group g, 0 to 60, columns 17g to 17g+16 (columns past 1022 are zero).
   * - ``syn_cpar_upd``
     - 17 x 30
     - Update u of column 17g+k in bits 30k+29:30k. The scheduler sets SC[c] to SC[c] times {alpha^150, alpha^90, alpha^30} plus u, where u is the syndrome of the column's 30 parity bits, parity row 986+p at degree 29-p.

The handed values are only guaranteed in the strobe cycle. From the next cycle on, the next block's information may already change columns 0 to 992 and rows 0 to 886, so the scheduler must copy them in the cycle of ``syn_hand_a``.

Groups are issued in increasing order, at most one per cycle, each exactly once per block, and only between ``syn_hand_b`` and ``syn_hand_c`` of the same block (never in the cycle of either strobe). A block handed with ``syn_hand_c`` and ``syn_hand_ok`` high has had all 61 groups. A block whose ``syn_hand_b`` came with ``syn_hand_ok`` low gets no groups. If a block breaks after its ``syn_hand_b``, because a parity word arrives with ``rxa_par_sync`` low or shows by its index that the word before it is missing, no group of that block is issued from 4 cycles after the ``rxa_par_valid`` of that word on, and groups still waiting then are dropped.

The strobes of a block always come in the order A, B, C, and a block can stop after A or after B. ``syn_hand_a`` comes for an info word 1911 only when info words 0 to 1911 of its block all arrived with sync set, consecutively and with one slot other than 3, so no strobe ever names slot 3. Every info word 1911 that arrives ends the previous block, whether its own block is handed or not, and any strobe still due for the previous block is dropped. ``syn_hand_b`` and ``syn_hand_c`` come when parity word 57 or 117 arrives with the slot of the last ``syn_hand_a``, provided that block has had A (for B) or B (for C) and has not been ended. A block whose information arrived whole but whose parity broke is therefore still handed at each trigger word that arrives, with ``syn_hand_ok`` low. A block with a gap or a word out of sync in its information gets no strobes at all.

The first rule matters for a block that an MFAS jump cuts short. For example, when the far end drops frame 2 of a block, frames 2 to 5 of the block in progress bring four mismatches, and the fifth mismatch comes where frame 6 was due. The MFAS count takes the received value there, which is 7, so the block has no frame 6 and its info word 1911 arrives 255 line words early, while the scheduler may still be decoding the block before it. Because the cut block is not handed, that decode runs to its end.

``syn_hand_ok`` is high at A when info words 0 to 1911 of the block all arrived with sync set, consecutively and with one slot, and parity words 0 to 51 of the same slot had done the same, with no parity word past 56 yet. At B it also needs parity words 52 to 57, and at C parity words up to 117 and all 61 groups issued. Parity words 118 to 127 are ignored. After a datapath reset, nothing is handed with ``syn_hand_ok`` high until a block has been seen from info word 0 and parity word 0, so the block that was in flight at the reset gets no strobe after it. A word that arrives in the first cycle with ``rst_n`` high is taken.

Scheduler and solvers (``cgf_itr``, ``cgf_bch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All 16 solver lanes move together.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``bch_in_valid``
     - 1
     - A group of 16 components.
   * - ``bch_in_syn``
     - 16 x 30
     - Syndrome word of lane k in bits 30k+29:30k.
   * - ``bch_in_len``
     - 16 x 10
     - Highest valid degree of lane k's component. A root at a higher degree is rejected.
   * - ``bch_out_valid``
     - 1
     - ``bch_in_valid`` delayed by exactly ``CGF_BCH_LAT`` cycles.
   * - ``bch_out_fail``
     - 16
     - Lane k failed. It then reports no errors.
   * - ``bch_out_nerr``
     - 16 x 2
     - Errors found, 0 to 3.
   * - ``bch_out_deg``
     - 16 x 3 x 10
     - Degrees of the errors, lane k error e in bits 30k+10e+9:30k+10e, in increasing degree. Unused entries are zero.

A solver succeeds when the syndrome is zero, or when the syndrome is that of exactly one error pattern of weight v, 1 to 3, and every one of its v positions is at a degree no higher than ``bch_in_len``. Otherwise it fails. A row at index r has highest degree 868 for r = 0 and 1022 otherwise. A column c has highest degree 1014 for c < 154 and 1015 otherwise.

While ``bch_out_valid`` is low, ``bch_out_fail``, ``bch_out_nerr`` and ``bch_out_deg`` are zero. When ``rst_n`` is asserted, every group in flight is dropped and produces no output. A group offered in the first cycle after reset is released is taken and leaves ``CGF_BCH_LAT`` cycles later.

The reduced build (``CGF_SMALL``) has ``CGF_NSOLV`` = 4 lanes over GF(2^5). Every field element, length and degree is then 5 bits wide and a syndrome word is 15 bits.

Scheduler to buffer (``cgf_itr`` to ``cgf_buf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``itr_flip_valid``
     - 1
     - The flip matrix of one group.
   * - ``itr_flip_col``
     - 1
     - 0 for a row pass, 1 for a column pass.
   * - ``itr_flip_first``
     - 1
     - Row pass 1. Every tile is written without a read.
   * - ``itr_flip_group``
     - 6
     - Group g, 0 to 63.
   * - ``itr_flip_slot``
     - 2
     - Block slot.
   * - ``itr_flip_map``
     - 16 x 1024
     - Bit 1024k+x. Row pass: row 16g+k, column x. Column pass: column 16g+k, row x. Positions outside the array are zero.
   * - ``itr_blk_start``
     - 1
     - The scheduler starts the block in ``itr_blk_slot``.
   * - ``itr_blk_done``
     - 1
     - The block in ``itr_blk_slot`` is finished.
   * - ``itr_blk_slot``
     - 2
     - Slot of the start or finish.
   * - ``itr_blk_decoded``
     - 1
     - With ``itr_blk_done``: the bitmap of the block is valid and must be applied.
   * - ``itr_blk_uncorr``
     - 1
     - With ``itr_blk_done``: a syndrome is nonzero after column pass 7, or the decode was cut.
   * - ``buf_rd_start``
     - 1
     - From the buffer: the readout of the block in ``buf_rd_slot`` starts now. A decode still running on that slot is cut.
   * - ``buf_rd_slot``
     - 2
     - Slot of the readout.

Groups of a half-pass arrive in increasing order. A group's matrix is XORed into the block's bitmap. Row pass 1 sends every group 0 to 63 once, groups 0 to 60 before ``syn_hand_c`` and groups 61 to 63 after it.

The matrix of a group issued in cycle t is on ``itr_flip_map`` in cycle t+15. A block that was not ok at every handoff strobe still gets ``itr_blk_done``, with ``itr_blk_decoded`` low, in the cycle after its ``syn_hand_c``. If row pass 1 had already started for it, its bitmap holds some flips, which the buffer ignores.

Decode schedule
~~~~~~~~~~~~~~~

The schedule depends only on the handoff strobes, never on the errors. Let B be the cycle of ``syn_hand_b`` and C the cycle of ``syn_hand_c`` of a block that was ok at all three strobes. Cycle numbers below are the cycles in which a signal is high.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Row pass 1, group g = 0 to 60 issued
     - B+1+g
   * - ``itr_blk_start``
     - C+1
   * - Row pass 1, group g = 61 to 63 issued
     - C+g-60
   * - Half-pass h = 1 to 13 (odd h is column pass (h+1)/2, even h is row pass h/2+1), group g issued
     - C+40+88(h-1)+g
   * - Column-pass group issued in cycle t announced on ``itr_pre_*``
     - t-3
   * - Result of the group issued in cycle t on ``itr_res_*``
     - t+12
   * - Veto for that result sampled on ``rvt_veto``
     - t+14
   * - Flip matrix of that group on ``itr_flip_*``
     - t+15
   * - ``itr_blk_done`` with ``itr_blk_decoded`` high
     - C+1184 (C + ``CGF_DECODE_CYCLES``)

The last group of a half-pass is folded into the other dimension in cycle t+16, so every syndrome is settled well before the next half-pass reads it. ``syn_hand_c`` must come at least 62 cycles after ``syn_hand_b``, which the frame timing gives with more than a thousand cycles to spare. Testbenches can compare the decoder syndromes through the hierarchical names ``u_state.itr_sr_q`` (row r in bits 30r+29:30r) and ``u_state.itr_sc_q`` (column c likewise) inside ``cgf_itr``. At the first cycle of each half-pass every entry equals the syndrome of the received block XOR the flips sent so far.

A decode is cut when ``buf_rd_start`` names its slot, or when ``syn_hand_a``, ``syn_hand_b`` or ``syn_hand_c`` arrives while it runs (outside the gearbox envelope only). Issue stops at once, every group in flight is dropped, and ``itr_blk_done`` follows in the next cycle with ``itr_blk_decoded`` and ``itr_blk_uncorr`` high. Flip matrices already sent stay in the bitmap.

Buffer readout (``cgf_buf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer writes every info word into a ring of 6,144 words when its ``rxa_info_valid`` comes and reads it back exactly ``CGF_D_RX`` - ``CGF_RXA_LAT`` cycles after its ``rxa_first``. The output valid is therefore ``rxa_first`` delayed by that amount in every cycle, whatever the data, the alignment state or the decode. The terminal top maps the stream to ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tuser[2:0]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``buf_out_valid``
     - 1
     - One info word, ``CGF_D_RX`` - ``CGF_RXA_LAT`` cycles after its ``rxa_first``.
   * - ``buf_out_data``
     - 512
     - The word, with its block's flips XORed in when that block was decoded. In RS mode, the RS corrections of its frame rows instead. In bypass, the word as received.
   * - ``buf_out_sof``
     - 1
     - ``rxa_info_sof`` of the word.
   * - ``buf_out_err``
     - 1
     - The word was not corrected: its block was not started, not decoded, cut, or reported uncorrectable. In RS mode, one of its lanes is in a frame row that is not RS decoded or holds an uncorrectable codeword.
   * - ``buf_out_oof``
     - 1
     - ``rxa_info_sync`` of the word was low.

The sideband outputs are low while ``buf_out_valid`` is low. Info word i of a block holds information bits q = 512i to 512i+511, bit q = 512i+k in data bit 511-k, at row (q+154)/993 and column (q+154) mod 993. For example, word 0 covers row 0, columns 154 to 665, and word 1 covers row 0, columns 666 to 992, then row 1, columns 0 to 184.

``buf_rd_start`` pulses 7 cycles before ``buf_out_valid`` of every word with index 0 and ``rxa_info_sync`` high, with that word's slot on ``buf_rd_slot``. For a block with no slot that is 3, which cuts no decode. A word with slot tag 3 fetches no bitmap row and takes no mask.

The RS records from ``cgf_rs`` are stored by the delay ring position of the info word that opens their frame row, that is the word that holds the row's lane 0 (info word i opens a row when 4i mod 239 is 0 or above 235). Each bank of the ring is cut into 35 sections of 59 words (the last one 42 words), and each section holds one record of 2,049 bits with its counts (105 records in one 1R1W RAM). The opening words of consecutive frame rows are 59 or 60 words apart, so two records never wait in the same section. When an opening word is written, the buffer notes its section, the low six bits of its ring offset and its slot tag under its frame row, and clears the section's fresh mark. A record of ``cgf_rs`` goes to the section noted for its frame row if the slot tag matches and that note has not been used yet. Otherwise it is dropped. Tag 3 is kept like a slot here, so the frame rows of a block with no slot are RS corrected as any other. The record is then marked fresh and keeps the noted offset bits. The readout fetches at every word that opens a row (and at any word that reaches a new row without opening it) and takes the record only if it is fresh and its offset bits match the word's own, which clears the mark. So a frame row takes exactly the record of its own arrival, whatever the MFAS count did in between, and a row without one reads as not decoded. A record must arrive before the readout reaches its frame row, which the decode latency of ``cgf_rs`` gives with thousands of cycles to spare. Info word i has its first lane in frame row 4i div 239 of the block. A word takes a value for byte b of its lane j when an entry of codeword b in the record of the lane's frame row names the lane's position in that row. Every word keeps the ``rxa_info_rs`` and ``rxa_info_bypass`` it was written with in the delay ring, and the readout takes them from there, so each block is read out with its own mode and bypass whether or not it has a slot. The RS record of a frame row is judged with the ``rxa_info_rs`` and ``rxa_info_prev_rs`` of the word that opened the row, which the buffer notes with the row's section, because the records of a block's last frame rows arrive while the next block's words are already written. For example, two blocks in a row with no slot both carry tag 3, and a bypass set between their block starts applies to the second one only.

For example, when the MFAS count runs 16 to 21 and then takes a received 25 (three frames dropped at the far end), the slot does not change, and frames 25 to 29 bring frame rows 4 to 23 of that slot a second time. Each of them arrives five frames (1,195 info words) after the earlier frame with the same frame rows, so its opening words and records are in other sections and the readout applies each record to the rows it was decoded from.

A run is a sequence of words written one after the other in the same slot, each with an index one above the word before. A word with index 0 always begins a run. At ``itr_blk_start`` the buffer records the run that holds the newest word written to that slot, so the start must come after the ``rxa_info_valid`` of the block's word 1911 (the same cycle is allowed) and before any word of the next block of that slot arrives. A later ``itr_blk_done`` for the slot sets the result of that record. A word of the recorded run is corrected when the result has ``itr_blk_decoded`` high and has ``buf_out_err`` low when ``itr_blk_uncorr`` is also low. The record is dropped after its run's word 1911 has been read out, and ``itr_blk_done`` without a record is ignored. The result is sampled for each word 2 cycles before its ``buf_out_valid``. The scheduler reports a cut one cycle after ``buf_rd_start``, which leaves 4 cycles to spare.

Flip groups 2P and 2P+1 of one half-pass and slot must follow each other in the sequence of groups, the even one first, at most one group per cycle. The pair is XORed into tile row P (row pass) or tile column P (column pass) of the slot's bitmap, or written outright in row pass 1, so a bitmap never depends on what an earlier block left. The even group is held for as long as its partner takes, which covers the split of row pass 1 after group 60. Each slot's bitmap has 32 banks of 32 words of 1024 bits. Tile (I,J) sits in bank (I+J) mod 32, word I, and bit 32y+x of the word is row 32I+y, column 32J+x. Parity positions are stored like any other, and the buffer keeps the received parity of each slot so that corrected parity bits can be counted (see the next section).

``rst_n`` clears the pointers, the pacing ring and the block records, and the words in flight are lost. The bitmaps keep their contents until the next row pass 1 of each slot overwrites them. An ``rxa_first`` in the first cycle after reset is output normally.

Buffer to monitoring (``cgf_buf`` to ``cgf_pm``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer pairs every received code bit of a block with its flip and hands the pairs to ``cgf_pm`` in three streams. Info words are paired at the readout. Row parity is paired when the readout fetches a row, because the fetched row holds the 30 parity columns 993 to 1022. Column parity is paired once the readout has passed the block's info word 1911, by fetching the parity rows 986 to 1015 from the bitmap again. The received parity comes from a store of the ``rxa_par_*`` words (0 to 117) of each slot, written as they arrive whatever their sync flag. Words with slot tag 3 are not stored. Once word 117 of a slot is written, that store is sealed and takes no write until the next word 0 of the slot (specification, section "Monitoring").

For every slot, ``cgf_pm`` sums popcount(data & mask) as corrected ones and popcount(~data & mask) as corrected zeros over all three streams from a ``buf_pm_start`` to the slot's ``buf_pm_done``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``buf_pm_start``
     - 1
     - The readout of a word with index 0 starts, 7 cycles before its ``buf_out_valid``. The slot's sums are cleared.
   * - ``buf_pm_start_slot``
     - 2
     - Slot of that word.
   * - ``buf_pm_info_valid``
     - 1
     - One cycle before ``buf_out_valid`` of every word. ``cgf_pm`` adds a word with slot tag 3 to no block sum and takes it for the RS counts only.
   * - ``buf_pm_info_slot``
     - 2
     - Slot of the word.
   * - ``buf_pm_info_data``
     - 512
     - The word as received, before any flip.
   * - ``buf_pm_info_mask``
     - 512
     - The bitmap of the word's slot at the word's bits, whatever the block's status.
   * - ``buf_pm_rpar_valid``
     - 1
     - Row parity of one row, once per row a run reads (rows 0 to 985, in order), three cycles before ``buf_out_valid`` of the word that first needs the row.
   * - ``buf_pm_rpar_slot``
     - 2
     - Slot of the row.
   * - ``buf_pm_rpar_data``
     - 32
     - Bit j is the received parity bit of column 993+j (stream bit 30r+j). Bits 31:30 are zero.
   * - ``buf_pm_rpar_mask``
     - 32
     - Bit j is the bitmap at (r, 993+j). Bits 31:30 are zero.
   * - ``buf_pm_cpar_valid``
     - 1
     - Column parity of 32 columns of one parity row. A block has 960 of them, for tile column J = 0 to 31 and, within each J, parity row p = 0 to 29.
   * - ``buf_pm_cpar_slot``
     - 2
     - Slot of the block.
   * - ``buf_pm_cpar_data``
     - 32
     - Bit x is the received bit at (986+p, 32J+x), stream bit 29,580 + 30(32J+x) + p.
   * - ``buf_pm_cpar_mask``
     - 32
     - Bit x is the bitmap at (986+p, 32J+x). Column 1023 is padding and its flip is zero.
   * - ``buf_pm_done``
     - 1
     - The block's last compare has been sent.
   * - ``buf_pm_done_slot``
     - 2
     - Slot of the block.
   * - ``buf_pm_done_decoded``
     - 1
     - The block's flips were applied to its word 1911. Never for a block in RS mode.
   * - ``buf_pm_done_uncorr``
     - 1
     - Word 1911 left with ``buf_out_err`` high.

Column parity is counted only for a run whose word 1911 is read with a block record of its slot, and the count takes 32 x 36 = 1,152 cycles. It needs one bitmap fetch per compare, and a fetch waits for any cycle in which the readout fetches a row of the same slot or that slot's bitmap is read or written for an update. Neither happens inside the gearbox envelope, because the next block given the slot starts its row pass 1 more than 1,700 cycles after the count ends (see the specification's "Monitoring" section). ``buf_pm_done`` then comes 1,152 cycles after ``buf_out_valid`` of word 1911, and the block result 1,156 cycles after it (measured on every block by ``make test-top``, tests ``pm-random`` and ``pm-mask``).

``cgf_pm`` requires a slot's ``buf_pm_start`` to come at least 3 cycles after that slot's ``buf_pm_done``, and a slot's last ``buf_pm_info_valid`` to come at least 2 cycles before its ``buf_pm_done``. The buffer meets both by more than a thousand cycles.

Exactly 4 cycles after each ``buf_pm_done``, ``cgf_pm`` holds the block's result for one cycle. Testbenches read it through these hierarchical names inside ``cgf_pm``.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Description
   * - ``pm_blk_valid_q``
     - 1
     - A block result.
   * - ``pm_blk_slot_q``
     - 2
     - Slot of the block.
   * - ``pm_blk_ones_q``
     - 21
     - Corrected ones over every code bit of the block.
   * - ``pm_blk_zeros_q``
     - 21
     - Corrected zeros likewise.
   * - ``pm_blk_decoded_q``
     - 1
     - ``buf_pm_done_decoded`` of the block. Only such a block is counted.
   * - ``pm_blk_uncorr_q``
     - 1
     - ``buf_pm_done_uncorr`` of the block.

Scheduler and reverting (``cgf_itr``, ``cgf_rvt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rvt_undo_valid``
     - in
     - 16 x 3
     - Undo e of column lane k valid, bit 3k+e. Sampled in the issue cycle of a column-pass group and ignored in row passes.
   * - ``rvt_undo_row``
     - in
     - 16 x 3 x 10
     - Row of undo e of lane k in bits 30k+10e+9:30k+10e. A row of 1016 or more is ignored.
   * - ``rvt_veto``
     - in
     - 16
     - Lane k's own flips are withheld. Sampled two cycles after the result cycle.
   * - ``itr_pre_valid``
     - out
     - 1
     - A column-pass group will be issued exactly 3 cycles later.
   * - ``itr_pre_pass``
     - out
     - 3
     - Iteration of that group, 1 to 7.
   * - ``itr_pre_group``
     - out
     - 6
     - Group g of that column pass.
   * - ``itr_res_valid``
     - out
     - 1
     - Solver results of one group, in every half-pass.
   * - ``itr_res_col``
     - out
     - 1
     - 0 for a row pass, 1 for a column pass.
   * - ``itr_res_pass``
     - out
     - 3
     - Iteration, 1 to 7.
   * - ``itr_res_group``
     - out
     - 6
     - Group g. Lane k is row or column 16g+k.
   * - ``itr_res_fail``
     - out
     - 16
     - Lane k failed.
   * - ``itr_res_nerr``
     - out
     - 16 x 2
     - Errors found by lane k, 0 when it failed.
   * - ``itr_res_pos``
     - out
     - 16 x 3 x 10
     - Array index of error e of lane k in bits 30k+10e+9:30k+10e (column in a row pass, row in a column pass), in decreasing index. Unused entries are zero.

An undo is a flip like any other. Its syndrome is added to SC[c] before the solver sees the column, its position goes into the flip matrix and the row accumulator, and it is applied whether or not the lane is vetoed. A veto withholds only the lane's new flips, so SC[c] then keeps the syndrome the solver saw. The idle lanes (rows 1016 to 1023 and column 1023) always report success with no errors. With ``rvt_undo_valid`` and ``rvt_veto`` tied low the scheduler runs plain iterative decoding.

Every column-pass group is announced on ``itr_pre_*``, and only those. A cut in the three cycles between the announcement and the issue drops the group, and the undos that ``cgf_rvt`` prepared for it are then ignored.

``cgf_rvt`` works only from these streams, so the decode schedule does not depend on it. It keeps four row vectors of 1024 bits in flops: the rows zero at load, the revert marks, the clean snapshot of the running column pass, and the next snapshot, which the running row pass builds as the complement of its failures OR its marks. Row pass 1 sets zero[r] for every row that succeeds with no error, which is exactly a row whose loaded syndrome is zero. A row-pass result sets the marks of its 16 rows to the failures on rows of the snapshot, from row pass 2 on, and the first group of every row pass clears all other marks. The announcement of group 0 of a column pass copies the next snapshot into the snapshot. ``itr_blk_done`` and row pass 1 clear the marks and the snapshot, so a cut block leaves nothing behind.

The tentative flips of a column pass are kept in a 1R1W store (``cgf_ram_1r1w``) of 128 words of 528 bits, one word per group and pass parity (address {pass[0], g}). Entry e of lane k sits in bits 11(3k+e)+10:11(3k+e) as a valid bit above the 10-bit row, and entry e is the solver's error e. The cycle after each column-pass result the group's word is written, an entry being valid when its row is in the snapshot and its lane is not vetoed. Column pass 7 writes nothing. The announcement of a group of column pass 2 to 7 reads the word of the previous pass, and the entries whose rows are marked leave as ``rvt_undo_*`` in the issue cycle. The read and the write of one cycle always differ in pass parity, so they never meet on one word. In every column pass a lane whose result touches a row with zero[r] set is vetoed.

The dead-pattern flag (specification, section "Dead-pattern flag") uses seven more vectors of 1024 bits: quiet rows, quiet columns, the triple bits of the running half-pass, and hit and mixed bits for rows and for columns. A result writes the quiet and triple bits of its own 16 lanes and clears their hit and mixed bits after reading them. The quiet columns are written the cycle after a column result, together with the veto. A row result looks up its columns in the quiet columns through the lookup that a column result uses for the clean snapshot. The cycle after each flip matrix, the OR of its 16 lanes goes into the hit bits of the crossing direction, and the OR of the lanes whose triple bit is clear into the mixed bits. ``rvt_blk_dead`` rises the cycle after a result that finds a dead pattern, from row pass 2 on, and stays high until the first result of the next block's row pass 1, so it is valid with ``itr_blk_done``. ``cgf_core`` ORs it into ``itr_blk_uncorr`` for a decoded block.

In the terminal top the flip matrix reaches ``cgf_buf`` through the bounds check of ``cgf_rvt`` (``rvt_flip_map``, combinational, same cycle as ``itr_flip_map``). A bit is kept when its position is in the array: rows 0 to 1015, columns 0 to 1022 and not row 0 with column 0 to 153. Any other set bit is dropped and sets ``sts_flip_oob`` two cycles later.

Framer to encoder (``cgf_txf``, ``cgf_enc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framer passes every info slot to the encoder, the client word or zeros, with FAS, MFAS and the announcement already in place. The encoder keeps the parity ring, two blocks of 128 words, and the framer reads it through a read port with a fixed read latency of one cycle. The RS encoder sits behind a second port with the same timing, ``txf_rs_rd`` and ``txf_rs_fec``, which the framer drives for every parity word, and the framer takes ``rs_enc_data`` in the cycle after it. The ring is read in both modes as it is in super-FEC mode, and the framer uses its word or the RS word by the table in "Mode control".

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``txf_enc_clear``
     - 1
     - Synchronous clear of the encoder's control state. High after reset and from the request cycle of a transmit slip until the request cycle of the next block start has ended, so the first word taken is info word 0. The ring keeps its contents.
   * - ``txf_info_valid``
     - 1
     - An info word, in the cycle after the request whose line word holds its first lane.
   * - ``txf_info_data``
     - 512
     - The info word as it is sent, before scrambling.
   * - ``txf_info_index``
     - 11
     - Info word index in its block, 0 to 1911.
   * - ``txf_info_start``
     - 1
     - Index 0, the first word of a block.
   * - ``txf_info_slot``
     - 1
     - Ring half of the block, MFAS[3].
   * - ``txf_par_rd``
     - 1
     - Read of one parity word, in the cycle after the request whose line word holds its first FEC lane.
   * - ``txf_par_slot``
     - 1
     - Ring half of the owning block.
   * - ``txf_par_index``
     - 7
     - Parity stream word k, 0 to 127, stream bit 512k first.
   * - ``enc_par_data``
     - 512
     - The word read, in the cycle after ``txf_par_rd``.
   * - ``txf_rs_rd``
     - 1
     - Read of one RS parity word, in the cycle after the request whose line word holds its first FEC lane, for every parity word.
   * - ``txf_rs_fec``
     - 3
     - Bit 2 is set for an odd frame row, and bits 1:0 give k for FEC lanes 4k to 4k+3 of that frame row.
   * - ``rs_enc_data``
     - 512
     - The RS parity word, in the cycle after ``txf_rs_rd``.

Every index of a block arrives once and in order, at most one word per cycle. Each ring word is written once and then read exactly once before it is written again. The framer does not read the ring for frame rows 0 to 17 of the first block after reset. Row parity word k is written 8 cycles after the info word that completes its last row, and words 57 to 127 from 8 to about 80 cycles after info word 1911. The framer reads them no earlier than 62 and 65 line words after those info words.

RS encoder and decoder (``cgf_rs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cgf_rs`` holds the RS encoder (``cgf_rs_enc``) and the RS decoder (``cgf_rs_dec``). Both run in every mode, and the top decides whether their results are used. The encoder takes the same info words as ``cgf_enc`` and has a read port with the parity ring's timing. In the top its read inputs are driven by the framer's ``txf_rs_rd`` and ``txf_rs_fec``.

.. list-table:: Encoder
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``txf_info_valid``, ``txf_info_data``, ``txf_info_index``
     - in
     - 1, 512, 11
     - As on the framer to encoder stream. Every index of a frame arrives once and in order.
   * - ``txf_par_rd``
     - in
     - 1
     - Read of one FEC word, in the cycle after the request whose line word holds its first FEC lane.
   * - ``txf_par_fec``
     - in
     - 3
     - Bit 2 is set for an odd frame row (1 or 3 of the frame), bits 1:0 give the FEC word q (FEC lanes 4q to 4q+3). These are bits 2:0 of the parity ring index of the same line position.
   * - ``rs_enc_data``
     - out
     - 512
     - The FEC word read, in the cycle after ``txf_par_rd``, lane order as on the line.

A frame row's parity can be read from the cycle of the info word that holds its lane 238 (the read then returns the parity being written) until the first info word of the frame row two rows later. The normal framer timing reads FEC word 0 of frame rows 0, 1 and 2 in exactly the cycle of that info word, so the encoder latency ``CGF_D_TX`` stays 8 in RS mode. A read of a frame row whose info words did not all arrive since the last one of the frame row two earlier returns unspecified data.

The decoder takes the aligner streams exactly as ``cgf_syn`` does (``rxa_info_valid``, ``_data``, ``_index``, ``_slot``, ``_sync`` and ``rxa_par_valid``, ``_data``, ``_index``, ``_slot``, ``_sync``). Parity word k of a block is FEC word k mod 4 of frame row 18 + k div 4 of that block for k < 56, and of frame row k div 4 - 14 of the next block for k >= 56. The FEC lanes of frame rows 0 to 17 carry the slot tag of the block before, so the decoder joins such a row with its info part by frame row alone and takes the row's tag from its info words. It gives one record for every frame row whose FEC word 3 arrives, exactly 85 cycles after the ``rxa_par_valid`` of that word.

.. list-table:: Decoder record
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``rs_rec_valid``
     - 1
     - The record of one frame row. The fields below are valid in this cycle only.
   * - ``rs_rec_slot``
     - 2
     - Slot tag (0 to 3) of the block the frame row belongs to. For frame rows 0 to 17 it is the tag of the row's info words, and it is not specified for such a row whose info words did not all arrive since reset (its ``rs_rec_dec`` is then low).
   * - ``rs_rec_frow``
     - 5
     - Frame row 0 to 31 within its block.
   * - ``rs_rec_dec``
     - 1
     - The frame row was decoded: all 255 of its lanes arrived in order with the sync flag set since reset. When low, every field below is zero.
   * - ``rs_rec_uncorr``
     - 16
     - Bit b is set when codeword b is uncorrectable. It then has no entries.
   * - ``rs_rec_ent_valid``
     - 128
     - Bit 8b+e marks entry e of codeword b. The valid entries of a codeword come first.
   * - ``rs_rec_ent_lane``
     - 1024
     - Bits 8(8b+e)+7:8(8b+e), lane 0 to 254 of the entry, increasing with e.
   * - ``rs_rec_ent_value``
     - 1024
     - Bits 8(8b+e)+7:8(8b+e), the error value, which is XORed into byte b of that lane.
   * - ``rs_rec_symbols``
     - 8
     - Corrected symbols of the frame row, 0 to 128.
   * - ``rs_rec_corr_cws``
     - 5
     - Codewords with 1 to 8 corrected symbols.
   * - ``rs_rec_uncorr_cws``
     - 5
     - Uncorrectable codewords.
   * - ``rs_rec_fec_ones``, ``rs_rec_fec_zeros``
     - 11, 11
     - Corrected bits in the FEC area (lanes 239 to 254) that were received as one and as zero. The info area bits are counted where the corrections are applied, because only the buffer holds the received info bytes.

For example, a frame row whose codeword 3 has errors at lanes 17 and 240 gives entries 24 and 25 with lanes 17 and 240, ``rs_rec_symbols`` = 2, ``rs_rec_corr_cws`` = 1, and the bits of entry 25 counted in ``rs_rec_fec_ones`` and ``rs_rec_fec_zeros``.

Meeting on one resource
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write and read of the data delay buffer in one cycle
     - They are always in different banks, because the read trails the write by 2,048 to 4,096 words (3,453 to 3,952 within the gearbox envelope with slips, 3,649 to 3,765 measured with spread, bunched and random gaps).
   * - A readout row fetch and a bitmap update of one slot in one cycle (only once the readout has cut a running decode)
     - The fetch wins and the update of that pair is dropped. The block is flagged anyway. The cut takes effect in the ``buf_rd_start`` cycle, which is also the cycle of the block's first row fetch, so an update can already be dropped in that cycle.
   * - ``itr_blk_start`` for a slot while another block of that slot is still being read out
     - Does not occur. A slot is given again only after 6,000 line words, so the start of the later block comes at least 7,022 line words after the earlier block's word 1911, and at one line word a cycle at most that is more than the 5,816 cycles after which the word is read out.
   * - A decode and the readout of one slot
     - The readout start cuts the decode. The flips made so far are applied and the block is flagged.
   * - Row pass 1 of a new block and a bitmap left by an earlier block in the same slot
     - Row pass 1 overwrites every tile, so nothing of the earlier block remains. It starts at least 6,066 line words after the earlier block's word 1911, after that block's readout in every case, and inside the gearbox envelope more than 1,700 cycles after its parity count.
   * - A flip and its undo at one position in one group
     - They cancel, because the matrix is XORed.
   * - Block b+1's information and the syndromes block b still hands over at B and C
     - They never share a register. Block b+1 first reaches row 887 at its info word 1719, long after block b's B, and the parity columns and rows are only written by parity words.
   * - A rejected ``syn_hand_c`` and a cut in one cycle
     - The cut is reported first and the rejected block's ``itr_blk_done`` follows one cycle later.
   * - Row parity write and column parity write to the parity ring in one cycle
     - The row parity word is written and the column parity word waits one cycle.
   * - Write and read of one parity ring word in one cycle
     - Does not occur, because a word is read at least 50 cycles after it is written and its next write is a block later.
   * - Write of an RS record and its fetch by the readout in one cycle
     - Does not occur inside the gearbox envelope, because the readout reaches a frame row about 5,700 cycles after its record is written and the next record in that section comes a ring lap later. If it did, the fetch would return the old data and the record would stay marked fresh until the next word that opens a row in its section clears it.
   * - A mode switch at a receive block start and a bypass change in the cycle before it
     - Both apply to the block that starts there. A bypass change in the cycle of the block start applies from the next block.
   * - A PM tick in the cycle of a block result (``pm_blk_valid_q``) or an RS frame row (``rs_pm_valid``)
     - The event is counted in the interval that the tick closes. An event in the cycle after the tick opens the new interval.
   * - A column parity fetch and a readout fetch or a bitmap update of the same slot (outside the gearbox envelope only)
     - The readout fetch or the update goes ahead and the column parity count waits one cycle. The update can be row pass 1 of the next block given the slot, which then spoils the count.
   * - A read of a slot's received parity store and a write of the next block given that slot
     - Does not occur inside the gearbox envelope. Block b reads its row parity up to its word 1911 and its column parity up to 1,116 cycles after that word is read out. The next block given the slot writes its parity word 0 no earlier than 1,677 cycles after that word is read out, over 500 cycles after b's count has ended. Outside the envelope the write can come during b's readout and spoil b's counts.
   * - A parity word for a sealed store (the frames after a receive MFAS jump, whose frame rows 0 to 17 carry the slot of the block before)
     - The word is not stored, so the count of the block in that slot reads its own parity. The store is written again from the next word 0 of the slot.
   * - An event and a write of 1 to its ``INT_STATUS`` bit in one cycle
     - The event wins and the bit stays set, so ``irq`` does not drop.
   * - A read of a ``PM_*`` register in the cycle of ``pm_tick``
     - The read returns the counts of the interval before. The counts of the interval that the tick closes are in place when ``INT_STATUS.PM_TICK`` is set.
   * - A write of ``FEC_CTRL`` while a committed change is being announced (``STATUS.PENDING`` high)
     - The write changes only the request. The announced change goes on to its switch block unchanged, and a commit made before the switch is accepted on the APB side and ignored by the transmitter.
   * - A write of a control register while ``presetn`` is being released
     - The transfer waits with ``pready`` low and completes in the first cycle out of reset, so it is never lost to the reset.
