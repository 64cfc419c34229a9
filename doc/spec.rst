Cagayan-FEC specification
=========================

Design in brief
---------------

Cagayan-FEC is the line side of a 100G OTU4 port. On receive it finds the OTU4 frame in the raw 512-bit words of the SerDes gearbox, descrambles it and corrects one super-FEC block of eight frames at a time. The super-FEC is a product code of binary BCH rows and columns with t=3 over GF(2^10), decoded in the syndrome domain by seven row and column iterations with dynamic reverting. G.709 RS(255,239) is kept as a second FEC mode. On transmit the block encodes, frames, scrambles and can inject errors.

The main idea to keep in mind is that latency is fixed by construction. Every received info word leaves exactly ``CGF_D_RX`` cycles after it arrived, whatever the errors, the alignment state or the FEC mode. The decoder does not race a deadline. It runs a fixed schedule of 14 half-passes on every block, and the budget below shows that it is always finished before the readout reaches the block.

There is one clock, ``clk``, at 320 MHz in the reference flow (3.125 ns on ASAP7). All streams are 512-bit words with a valid and no backpressure. A word holds four 128-bit lanes of 16 bytes. Bit 511 is sent first, and byte 0 of a word is bits 511:504. The ports and the streams between units are specified in the interface page (``doc/interface.rst``). This page gives the behavior behind them. Constants named ``CGF_*`` are localparams in ``rtl/include``.

::

                 +---------+   info words    +---------+   corrected info words
   rx_line ----->| cgf_rxa |---------------->| cgf_buf |----------------------> m_axis (terminal)
                 +---------+                 +---------+                        transmit side (regenerator)
                      |                         ^   |
                      | info and parity words   |   | readout start
                      v                         |   v
                 +---------+    handoffs     +---------+          +---------+
                 | cgf_syn |---------------->| cgf_itr |<-------->| cgf_bch |  16 solvers
                 +---------+  column parity  +---------+          +---------+
                                                  ^
                                                  v
                                             +---------+
                                             | cgf_rvt |  reverting records
                                             +---------+

                 +---------+                     line words
   s_axis ------>| cgf_txf |-------------------------------------------------> tx_line
                 +---------+
                   |     ^
        info words |     | parity ring
                   v     |
                 +---------+
                 | cgf_enc |
                 +---------+

   cgf_rs (RS mode), cgf_pm (counters) and cgf_csr (APB4 registers) sit beside both paths.

Two tops share one core. ``cgf_term_top`` has the line ports and AXI4-Stream client ports. ``cgf_regen_top`` has line ports only and re-encodes the corrected receive stream in one cut-through path.

.. list-table:: Units
   :header-rows: 1
   :widths: 14 66 20

   * - Unit
     - Role
     - Status
   * - ``cgf_enc``
     - Product encoder: row parity on the fly, column remainders in flops with a shadow copy, checks on checks, parity ring
     - built
   * - ``cgf_txf``
     - Transmit framer: client gearbox, FAS and MFAS, parity into the FEC lanes, scrambler, error injector
     - built
   * - ``cgf_rxa``
     - Frame aligner: FAS search at all 512 bit offsets, hunt, presync and sync, OOF, LOF, OOM, descrambler, lane unpacking
     - built
   * - ``cgf_syn``
     - Syndrome generator of the arriving block, handoffs to the scheduler, column parity updates
     - built
   * - ``cgf_bch``
     - Sixteen pipelined t=3 solvers
     - built
   * - ``cgf_itr``
     - Iteration scheduler: decoder syndromes, crossing accumulators, half-pass sequencing
     - built
   * - ``cgf_buf``
     - Data delay buffer, flip bitmaps, fixed-delay readout
     - built
   * - ``cgf_term_top``
     - Terminal top
     - built
   * - ``cgf_rvt``
     - Dynamic reverting, bitmap bounds, uncorrectable flag
     - not built yet
   * - ``cgf_rs``
     - G.709 RS(255,239), 16-way interleaved, encode and decode
     - not built yet
   * - ``cgf_pm``
     - Corrected ones and zeros, uncorrectable blocks, BER estimate, SD and SF
     - not built yet
   * - ``cgf_csr``
     - APB4 registers and interrupts, mode and bypass control, loopbacks
     - not built yet
   * - ``cgf_regen_top``
     - Regenerator top
     - not built yet

The built units are simulated against the numbers on this page by their own tests and by the top-level testbench (``doc/test_plan.rst``). Without ``cgf_rvt`` the built design decodes without reverting.

Frame and lanes
---------------

The line carries OTU4 frames of 4 rows by 4080 bytes, sent row by row. We number frame rows 0 to 3 (G.709 counts them 1 to 4). With 16-byte lanes a frame row is 255 lanes and a frame is 1020 lanes, which is exactly 255 line words. After alignment every frame therefore starts on a word boundary.

.. list-table:: Lanes of a frame row
   :header-rows: 1

   * - Lanes
     - G.709 columns
     - Content
   * - 0
     - 1 to 16
     - Overhead (FAS and MFAS in frame row 0)
   * - 1 to 238
     - 17 to 3824
     - OPU4 payload
   * - 239 to 254
     - 3825 to 4080
     - FEC area, FEC lanes 0 to 15

Lanes 0 to 238 of every frame row form the information area. These are the columns that RS protects in G.709, so both FEC modes carry the ODU4 in the same positions, and a mode change only rewrites the FEC area. An info word is four consecutive information lanes, counted across frame rows. Because 239 is not a multiple of four, info words straddle frame rows. A frame holds 239 info words, and 16 of its 255 line words carry no first lane of an info word. Info word 0 of a frame starts with overhead lane 0 of frame row 0.

For example, info word 59 is made of lanes 236 to 238 of frame row 0 and lane 0 of frame row 1. Its first lane is in line word 59 of the frame, but its last lane only arrives in line word 63, after the FEC area of frame row 0. Info word 60 is lanes 1 to 4 of frame row 1, all in line word 64.

FAS, MFAS and the scrambler
---------------------------

Bytes 0 to 5 of frame row 0 carry FAS (0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28) and byte 6 carries MFAS, which counts frames modulo 256. The transmitter writes FAS and MFAS into bytes 0 to 6 of info word 0 of each frame before encoding. They are therefore information bits of the code like any others, and a client value in those bytes is not sent.

The scrambler is the G.709 frame-synchronous scrambler, x^16+x^12+x^3+x+1. Its state ``s[15:0]`` is set to 0xFFFF at the first (most significant) bit of the MFAS byte. From that bit to the last bit of FEC lane 15 of frame row 3, every bit is processed as follows::

   out  = s[15]
   line = data ^ out
   s    = {s[14:0], s[15] ^ s[14] ^ s[12] ^ s[3]}

The keystream starts with the bytes FF FF 0F 09 F6 36 C7 94, so an MFAS of 0x00 is sent as 0xFF. The FAS bytes are sent unscrambled. Everything else in the frame is scrambled, the FEC area included. Parity is computed on the unscrambled data, and the receiver descrambles with the same sequence before anything else sees the words.

``cgf_rxa`` finds FAS at any of the 512 bit offsets. A hunt hit moves to presync, and an exact FAS at the same position one frame later gives sync. In sync a FAS is errored only when more than two of its 48 bits are wrong, and the fifth errored FAS in a row returns to hunt (OOF). The two bits are allowed so that line errors which the FEC corrects do not drop the frame. At the decoding threshold (input BER 3.76e-3) a FAS has a wrong bit in about 16.5% of frames, so an exact match would see five in a row about once in 8,000 frames. Three or more wrong bits occur in about 8e-4 of frames, and five such FAS in a row in about 3e-16. Hunt and presync still need an exact FAS, because a tolerant search would lock on payload. LOF is declared after ``CGF_LOF_FRAMES`` frames (2568 by default, about 3 ms) out of frame in a row and cleared after as many in frame. Multiframe alignment is gained when two MFAS values in a row increment by one and lost after five mismatches in a row. The exact rules, including what happens in the cycle of a change, are in the aligner section of the interface page.

Blocks and slots
----------------

A super-FEC block is eight frames, starting with a frame whose MFAS[2:0] is 0. It spans 32 frame rows and 2040 line words and carries 1912 info words (978,944 bits). A multiframe of 256 frames holds 32 blocks, and MFAS[7:3] is the block number.

Each block in flight is given a block slot, 0 to 2, which selects its flip bitmap and tags its words. The slot comes from a modulo-3 counter that advances at every block start (info word 0 of a frame with MFAS[2:0] = 0). It is not derived from the block number, because 32 is not a multiple of 3. Block 30 and the next multiframe's block 0 would then share a slot only two blocks apart, while a bitmap is live for about 80 frame rows.

The product code
----------------

Rows and columns are binary BCH codes with t=3 over GF(2^10) with the primitive polynomial x^10+x^3+1. The generator is m1(x)m3(x)m5(x), of degree 30. A component is decoded from its odd syndromes S1, S3 and S5, where S_j is the sum of alpha^(j*d) over the degrees d of its one bits. A GF(2^10) element is a 10-bit vector in the polynomial basis, bit i being the coefficient of alpha^i, and a syndrome word holds {S5, S3, S1} with S1 in bits 9:0.

.. list-table:: Array
   :header-rows: 1

   * - Item
     - Value
   * - Array
     - 1016 rows (r = 0 to 1015) by 1023 columns (c = 0 to 1022)
   * - Row code
     - BCH(1023,993). Column c is at degree 1022-c.
   * - Column code
     - BCH(1016,986), shortened by 7. Row r is at degree 1015-r.
   * - Information
     - r <= 985 and c <= 992, less the virtual zeros: 978,944 bits
   * - Virtual zeros
     - r = 0 and c <= 153 (154 bits), always zero and never sent
   * - Row parity
     - r <= 985 and c >= 993: 29,580 bits
   * - Column parity
     - r >= 986: 30,690 bits, including 900 checks on checks at c >= 993
   * - Highest valid degree of a row
     - 868 for row 0, 1022 for rows 1 to 1015
   * - Highest valid degree of a column
     - 1014 for columns 0 to 153, 1015 for columns 154 to 1022

Every bit lies in a complete row codeword and a complete column codeword, the checks on checks included. The 60,270 parity bits on 978,944 information bits are an overhead of 6.16%, against 6.69% for RS(255,239).

Information-bit mapping
~~~~~~~~~~~~~~~~~~~~~~~

The information bits of a block are numbered q = 0 to 978,943 in transmission order. Bit b of info word w (``rxa_info_data[b]``, bit 511 first) is q = 512w + 511 - b. Bit q sits at

   r = (q + 154) div 993,  c = (q + 154) mod 993

so rows are laid end to end and straddle word boundaries. The first bit q = 0 is at (0, 154), q = 838 ends row 0 at (0, 992), q = 839 starts row 1 at (1, 0), and the last bit q = 978,943 is at (985, 992).

As an example, take info word 100 of a block. Its first lane is information lane 400, which is lane 161 of frame row 1, carried in line word 104 of the block's first frame. Its first bit is q = 51,200, so (q + 154) = 51,354 gives r = 51 and c = 711. That bit is at degree 1022 - 711 = 311 in row 51 and at degree 1015 - 51 = 964 in column 711.

Parity stream
~~~~~~~~~~~~~

The parity of a block is one stream of 65,536 bits, numbered p. It holds, in this order:

1. the row parity, rows 0 to 985, 30 bits each: bit (r, c) with c >= 993 is p = 30r + (c - 993);
2. the column parity, columns 0 to 1022, 30 bits each: bit (r, c) with r >= 986 is p = 29,580 + 30c + (r - 986), the last 30 columns being the checks on checks;
3. 5,266 reserved bits, p = 60,270 to 65,535, sent as zero and ignored on receive.

Each component's parity is therefore sent highest degree first.

The stream fills the FEC areas of the 32 frame rows that start 18 frame rows after the block's first frame row, 2048 bits per frame row. Counting frame rows from the block's first one, stream bit p is bit (p mod 128) of FEC lane ((p mod 2048) div 128) in frame row 18 + (p div 2048). A parity word k (stream bits 512k to 512k+511) is FEC lanes 4(k mod 4) to 4(k mod 4)+3 of frame row 18 + (k div 4). Frame rows 0 to 17 of a block thus carry the end of the previous block's stream and frame rows 18 to 31 the start of its own, so each FEC area belongs to exactly one block. For example, the first parity bit of row 500 is p = 15,000, which is bit 24 of FEC lane 5 in frame row 25.

.. list-table:: Landmarks of the parity stream
   :header-rows: 1

   * - Landmark
     - Stream bit
     - Parity word
     - Frame row, FEC lane
   * - First row parity bit (row 0)
     - 0
     - 0
     - 18, 0
   * - Last row parity bit (row 985)
     - 29,579
     - 57
     - 32, 7
   * - First column parity bit
     - 29,580
     - 57
     - 32, 7
   * - Last code bit (1015, 1022)
     - 60,269
     - 117
     - 47, 6
   * - Last stream bit
     - 65,535
     - 127
     - 49, 15

In frame row 47 FEC lanes 4 to 7 fill exactly one line word (line word 252 of the block's twelfth frame, line word 3057 counted from the block's first). We call it the block's last input word.

The lag of 18 frame rows is forced. Column parity depends on every information bit, the ODU4 rate leaves no room in the information area, and the encoder may not hold payload back. With this lag every row's parity is placed at least 62 line words after the last information bit it depends on (row 955 is the closest case), and the first column parity bit (line word 2101) comes 66 line words after the last information bit (line word 2035).

The component decoder
---------------------

Each of the 16 solvers in ``cgf_bch`` takes one syndrome word and the highest valid degree of its component (``bch_in_len``) per cycle. It accepts or rejects as follows.

1. If S1 = S3 = S5 = 0, it succeeds with no errors.
2. Otherwise let D = S1^3 + S3.
3. If D = 0, there is one error, at X = S1, exactly when S1 != 0 and S5 = S1^5. Any other syndrome with D = 0 fails.
4. If D != 0, the locator coefficients are sigma1 = S1, sigma2 = (S1^2 S3 + S5) / D and sigma3 = D + S1 sigma2. If sigma3 = 0 there are two errors, the roots of z^2 + sigma1 z + sigma2. Otherwise there are three, the roots of z^3 + sigma1 z^2 + sigma2 z + sigma3.
5. The quadratic is solved by z = S1 w, which gives w^2 + w + sigma2/S1^2 = 0. The table ``cgf_gf_quad_tab`` returns one root w0 when there is one, and the two locators are S1 w0 and S1 (w0 + 1).
6. The cubic is solved by z = y + sigma1, which gives y^3 + a y + b with a = sigma1^2 + sigma2 and b = sigma1 sigma2 + sigma3. If a != 0, y = a^(1/2) u turns it into u^3 + u + c with c = b / a^(3/2), and ``cgf_gf_cubic_tab`` returns two of the three roots when all three are distinct and in the field. The third is their sum. If a = 0, y^3 = b, and ``cgf_gf_cbrt_tab`` returns one cube root y0 of a nonzero b, the others being y0 alpha^341 and y0 alpha^682.
7. The solver succeeds only if it found exactly v distinct nonzero locators (v being 1, 2 or 3 from the steps above) and every locator X = alpha^d has d <= ``bch_in_len``. The error degrees are the logarithms d. Anything else is a failure, and a failure flips nothing.

A row error at degree d is at column 1022 - d, and a column error at degree d is at row 1015 - d. Note that a random syndrome word passes these rules with a probability of about 0.17, so a component with four or more errors is often miscorrected. Dynamic reverting exists to undo such miscorrections.

Decoding schedule
-----------------

Block b+1's information starts right where block b's ends, while the parity of block b's last rows is still to come. ``cgf_syn`` therefore hands block b to ``cgf_itr`` in three one-cycle parallel loads.

.. list-table:: Handoffs of block b
   :header-rows: 1

   * - Strobe
     - When
     - What is loaded
   * - ``syn_hand_a``
     - After info word 1911 (frame row 31, lane 238, line word 2035)
     - Partial column syndromes of columns 0 to 992, row syndromes of rows 0 to 886
   * - ``syn_hand_b``
     - After parity word 57 (frame row 32, FEC lane 7, line word 2101)
     - Partial column syndromes of columns 993 to 1022, row syndromes of rows 887 to 985
   * - ``syn_hand_c``
     - After parity word 117 (the last input word)
     - Row syndromes of the parity rows 986 to 1015

At ``syn_hand_a`` the parity of frame rows 18 to 30 has arrived (26,624 stream bits), which completes the row parity of rows 0 to 886. Block b+1's first info word touches columns 154 to 665, and its rows 0 to 30 follow within its frame row 0. Block b+1 reaches the row parity columns 993 to 1022 only at its own frame row 18. Between ``syn_hand_b`` and ``syn_hand_c`` the column parity of block b streams in, and ``cgf_syn`` turns each column's 30 parity bits into an update S_j <- S_j alpha^(30j) + u_j, where u is the syndrome of those 30 bits (parity row 986+p at degree 29-p). ``cgf_itr`` applies the updates 17 columns at a time, in 61 groups.

``cgf_itr`` must be finished with block b-1 at ``syn_hand_a`` of block b. Block b-1's last input word comes 1,018 line words earlier, which is at least 1,375 cycles at any gap placement, against a decode time of 1,184 cycles after the last input word. That leaves 191 cycles, or 127 cycles with the jitter allowance.

A half-pass issues 16 components per cycle, component 16g+k to solver k in cycle g, so 64 groups cover the 1016 rows or the 1023 columns (group 63 is padded with empty components). Groups are issued in increasing order, which is descending degree. A half-pass drains completely (solvers, crossing fold and bitmap writes) before the next one starts. There is no early termination. All 14 half-passes run on every block, and a block with nothing to correct takes exactly as long.

Row pass 1 is split. Its hidden part, groups 0 to 60 (rows 0 to 975), runs before ``syn_hand_c`` while the column parity arrives. Its tail, groups 61 to 63 (rows 976 to 1015 and padding), runs after ``syn_hand_c``, because group 61 already holds parity rows.

.. list-table:: Decode budget after the last input word
   :header-rows: 1

   * - Phase
     - Cycles
   * - Row pass 1, groups 0 to 60
     - hidden
   * - Row pass 1, groups 61 to 63
     - 40
   * - Column pass 1, then row and column passes 2 to 7 (13 half-passes of 64 issue and 24 drain cycles)
     - 13 x 88 = 1,144
   * - Decode after the last input word (``CGF_DECODE_CYCLES``)
     - 1,184
   * - Readout lead (``CGF_RD_LEAD``)
     - 64
   * - Total after the last input word
     - 1,248

Half-pass semantics
-------------------

A half-pass is defined on the whole pass, so the C model can match the RTL bit for bit without modelling cycles. Components of one dimension never interact within a half-pass. The decoder state is the row syndromes SR[0..1015], the column syndromes SC[0..1022], the flip bitmap and the reverting state.

Row pass k (k = 1 to 7):

1. Every row r with SR[r] != 0 is decoded from SR[r] as it stood at the start of the pass.
2. On success SR[r] is set to zero and the flips (r, 1022 - d) go into the bitmap and, through the accumulators, into the crossing column syndromes.
3. On failure nothing changes. If k >= 2 and row r was clean at the start of column pass k-1, row r is marked for revert.
4. At the end of the pass the accumulators are XORed into SC.

Column pass k (k = 1 to 7):

1. At the start of the pass the clean snapshot is taken: clean[r] is true when SR[r] = 0 or row r is marked for revert.
2. If k >= 2, before column c is decoded its record from column pass k-1 is read, and every tentative flip in it whose row is marked is undone. The undo changes SC[c] at once and the row through the accumulators, and it flips the bitmap bit back.
3. Column c is then decoded from SC[c] as restored. On success SC[c] is set to zero and the flips (1015 - d, c) are applied. A flip on a row with clean[r] true is tentative and goes into the column's record for the next column pass. Flips on other rows are firm.
4. In column pass 7, a column whose correction would touch a clean row is not corrected at all, because no later row pass could confirm it.
5. At the end of the pass the accumulators are XORed into SR.

After column pass 7 the block is uncorrectable if any SR or SC is nonzero. The flips made so far stay applied, and the block's words are flagged.

Dynamic reverting
~~~~~~~~~~~~~~~~~

The rules above are the dynamic reverting of the super-FEC. A column pass correction that lands on a row that was clean is only trusted if the next row pass can account for it. In row pass k+1, a row that was clean at the start of column pass k and now has a nonzero syndrome is decoded as usual. If it succeeds, its tentative flips stand. If it fails, the row is marked, and column pass k+1 undoes the tentative flips of column pass k on that row, column by column, just before each column is decoded. This deferred undo gives the same result as reverting all marked rows at the end of row pass k+1, because each undo only touches its own column's syndrome and, through the accumulators, the row. A marked row counts as clean in the next snapshot because its syndrome returns to zero once the undos are folded in.

Each row pass sets its marks afresh. Revert marks, records and the clean snapshot are cleared at the start of row pass 1. Row pass 1 marks nothing and column pass 1 undoes nothing.

``cgf_rvt`` holds the clean snapshot, the marks and the records (at most three flips per column and pass, with their tentative bits, 16 columns per cycle). Column pass k+1 reads column pass k's records while it writes its own, so the store is 1R1W or two one-port sets alternating by pass. ``cgf_rvt`` also checks every flip against the array before it reaches the bitmap: virtual zeros, component lengths and the padding of the 1024 by 1024 tile grid. A flip out of bounds is dropped and raises an error interrupt, and an assertion fires in simulation.

The C model implements the same rule set. Its step-by-step form is in the section "Reverting rules" of the model page (``doc/model.rst``), and the two pages must stay consistent.

Crossing updates
~~~~~~~~~~~~~~~~

The owning syndrome of a flip is set directly by the decode result. The crossing syndrome is updated through one accumulator array A[0..1023] of syndrome words, with a Horner step per issued group for each syndrome S_j (j = 1, 3, 5). The group's 16 by 1024 flip matrix (``itr_flip_map``) gives, for every crossing index x, the vector h[x] of the 16 lanes that flipped or undid position x.

.. list-table::
   :header-rows: 1

   * - Pass
     - Group g
     - A indexed by
     - Update per group
   * - Row
     - rows 16g to 16g+15
     - column c
     - A[c] <- A[c] alpha^(16j) + sum over k of h_k[c] alpha^(j(7-k))
   * - Column
     - columns 16g to 16g+15
     - row r
     - A[r] <- A[r] alpha^(16j) + sum over k of h_k[r] alpha^(j(14-k))

After group 63 the term of row 16g+k has been multiplied up to alpha^(j(1015 - 16g - k)), which is its degree 1015 - r in the column. In the same way a column term ends at degree 1022 - c in the row. For example, row 100 is lane 4 of group 6. It enters at alpha^(3j) and is then multiplied by alpha^(16j) in each of the 57 later groups, which gives alpha^(915j), the degree of row 100.

The first group of every half-pass loads A as if A were zero, so there is no separate clear. A block abandoned in mid-pass therefore leaves nothing behind in A.

The row pass 1 accumulators are folded into SC only after group 63, when every column parity update has been applied. The partial column syndromes from ``cgf_syn`` hold row r at degree 985 - r, and the parity updates multiply them by alpha^(30j), which brings them to the final degree 1015 - r.

Invariant: at every half-pass boundary, every syndrome equals the syndrome of the received block XOR the flip bitmap.

Flip bitmap
-----------

A row pass makes up to 48 flips per group at random columns. A column pass can make up to 96 per group, because each column can undo up to three tentative flips and then make up to three new ones. The flip-matrix builder, the bitmap masks and the accumulator inputs are sized for 96.

A row-major bitmap cannot take column-pass flips and a column-major one cannot take row-pass flips, so a block's bitmap is stored as 32 by 32 tiles. Tile (I, J) holds rows 32I to 32I+31 and columns 32J to 32J+31 of the 1024 by 1024 grid. The tiles are spread over 32 banks of 32 words of 1024 bits, tile (I, J) going to bank (I + J) mod 32 at word I. A tile row or a tile column touches every bank exactly once. A row pass covers one tile row every two groups and a column pass one tile column every two groups, so each bank does one read and one write per two cycles and one-port macros are enough. The flips of the two groups are merged into one mask per tile before the write.

Row pass 1 writes every tile outright, with no read, so each block rebuilds its bitmap from zero whatever a reset, a power-up or an abandoned block left behind. Tile row 30 (rows 960 to 991) straddles the hidden part and the tail of row pass 1, so the masks of group 60 are held until group 61 is merged. Rows 1016 to 1023 and column 1023 are padding and stay zero.

There are three bitmaps, one per block slot, each in its own macros. A bitmap is live from row pass 1 of its block to the end of that block's readout and parity count, about 80 frame rows. The readout reads word I of all 32 banks (tile row I) and rotates it back into column order. It applies a bitmap only to a block marked as decoded. The bitmap also covers the parity positions, which are never output but are counted by ``cgf_pm`` and checked by the invariant.

Receive path and latency
------------------------

``cgf_rxa`` turns the raw line words into aligned, descrambled words with a fixed delay (``CGF_RXA_LAT``). It packs the information lanes into info words tagged with block slot, word index, frame start and sync, and the FEC lanes into parity words. ``cgf_buf`` writes every info word into a circular buffer of 5,736 words (three banks of 1,912) at a free-running write pointer. The read trails the write by 1,912 to 3,824 words, so it is always in another bank, and a frame slip can never make a write collide with a read. The slot and word index of a word only select the bitmap.

Info word i leaves exactly ``CGF_D_RX`` = 5,816 cycles after the ``rx_line_valid`` cycle of the line word that held its first lane (at a bit offset, the received word that completes the aligned word holding that lane), with its block's flips XORed in if the block was decoded. A word is complete long before then, so the output pacing is the input pacing delayed by D_RX, and the output word count equals the input word count for every block by construction. D_RX is one constant for all modes and states.

Block latency is measured from a block's last input word to its first output word. It equals D_RX minus the block's arrival span, the time from the block's first line word (line word 0 of its first frame) to its last input word (line word 3057, carrying parity word 117). Only the gearbox sets the span.

.. list-table:: Latency
   :header-rows: 1

   * - Quantity
     - Value
   * - Per-word receive delay ``CGF_D_RX``
     - 5,816 cycles, for every word in every mode and state
   * - Arrival span
     - 4,366 to 4,485 cycles, depending on gap placement and framing phase
   * - Block latency
     - 1,331 to 1,450 cycles, identical for every block of a run
   * - Requirement on block latency
     - at most 1,536 cycles
   * - Gearbox jitter ``CGF_JITTER`` (J)
     - 32 cycles per word
   * - Encoder latency ``CGF_D_TX``
     - 8 cycles (requirement: at most 64)
   * - Regenerator delay D_REGEN
     - D_RX + D_LINK + ``CGF_D_TX``, fixed when ``cgf_regen_top`` is built

The gearbox envelope is 255 words in every 374 cycles. Where the 119 empty cycles fall inside the period is chosen once per run (spread evenly, bunched or seeded random) and repeated in every period, and each word may move by at most J cycles from that pattern. A block is 2040 line words, exactly eight periods, so every block of a run starts at the same phase of the period and has the same span. The last input word is line word 3057 = 11 x 255 + 252, so the span is 11 x 374 = 4,114 cycles plus the time from one word to the word 252 places later. That time is at least 252 cycles (no gap in between) and at most 374 - 3 = 371 (all 119 gaps in between), which gives 4,366 to 4,485 cycles. Bunched gaps reach both ends depending on where the frame falls in the period, and evenly spread gaps give 4,483 or 4,484.

D_RX and J follow from two conditions. The decode needs 1,248 cycles after the last input word (40 + 13 x 88 = 1,184 for decoding plus the 64-cycle readout lead), and jitter can stretch or shrink a span by 2J:

   D_RX >= 4,485 + 2J + 1,248 and D_RX <= 4,366 - 2J + 1,536, so 5,733 + 2J <= D_RX <= 5,902 - 2J.

A D_RX exists for J <= 42. With J = 32 the range is 5,797 to 5,838, and D_RX = 5,816 leaves 19 cycles of decode margin and 22 cycles of latency margin.

Within a run the block latency is identical for every block, under random errors, dead patterns, loss of frame and mode changes alike. With jitter the per-word delay stays D_RX and a block's latency moves only by the arrival jitter of its first and last line words. Only a change of framing against the gearbox period, such as a far-end restart, moves the span within a run. The per-word delay never moves.

Transmit path
~~~~~~~~~~~~~

``cgf_txf`` takes a client info word in the cycle of the ``tx_line_req`` whose line word holds the word's first lane, so its pacing matches the receive readout. That client word leaves in the line word driven ``CGF_D_TX`` = 8 cycles later. ``cgf_enc`` sees every info word after FAS and MFAS are written into it, computes row parity on the fly and column parity into a shadow copy at each block end, and fills the parity ring. ``cgf_txf`` reads the ring into the FEC lanes with the 18 frame row lag, then scrambles and applies the error injector.

Regenerator delay
~~~~~~~~~~~~~~~~~

In the regenerator, transmit line word k leaves exactly D_REGEN cycles after receive line word k arrived. The transmit timing is slaved to the receive timing. Info word i leaves the readout D_RX after the line word holding its first lane, reaches the transmit side D_LINK cycles later (the fixed registering between the readout and the transmit framer in ``cgf_regen_top``), and is taken at the request of that same line slot. So

   D_REGEN = CGF_D_RX + D_LINK + CGF_D_TX = 5,824 + D_LINK cycles.

Line words that carry no info word start follow the same delayed request pattern. The number is fixed when the regenerator top is built.

RS mode
-------

In RS mode each frame row is protected on its own by G.709 RS(255,239) over GF(256) with x^8+x^4+x^3+x^2+1, 16-way byte interleaved as in G.709 Annex A. In lane terms, byte b of lane L of a frame row is symbol L of codeword b, lane 0 being the first (highest-order) symbol and FEC lanes 0 to 15 (lanes 239 to 254) the 16 parity symbols. There is no block code and no lag.

The receive side uses the same delay buffer and readout, so the latency does not change. ``cgf_rs`` computes the 16 codewords' syndromes as each frame row arrives, decodes them fast enough to keep up with a frame row at the full gearbox burst rate, and writes each frame row's corrections (at most 8 bytes per codeword) into a record that ``cgf_buf`` applies when that frame row is read out. On transmit ``cgf_rs`` writes the 16 parity lanes of each frame row.

An FEC mode change only rewrites the FEC area. The FEC area of frame rows 0 to 17 of the first block after a change still carries what the previous mode put there, so RS decoding is applied only to frame rows whose information and FEC area are both in RS mode.

Errors, states, mode changes and resets
---------------------------------------

The datapath has the reset ``rst_n`` and the APB4 registers have their own ``presetn``, both on ``clk``. The rules below are what verification checks. Rows that depend on a unit marked "not built yet" describe the behavior to be built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Rule
   * - OOF or a frame slip during a block's information or parity span
     - The block is not decoded. Its words pass uncorrected at D_RX with ``m_axis_tuser[1]`` set (and ``m_axis_tuser[2]`` for words whose first lane arrived out of frame). Decoding resumes with the first complete block.
   * - A block abandoned in mid-decode (frame loss)
     - It leaves no state. The accumulator array is loaded as zero by the first group of each half-pass, revert marks and the clean snapshot are cleared at the start of row pass 1, and the bitmap is rewritten by row pass 1.
   * - Decode not finished when the block's readout starts (gearbox outside its envelope)
     - The remaining half-passes are dropped, the flips made so far stand, and the block is flagged.
   * - Block uncorrectable after seven iterations
     - Its words carry ``m_axis_tuser[1]`` and the block is counted. Latency is unchanged.
   * - RS codeword uncorrectable (not built yet)
     - No correction for it. It is counted.
   * - TX client not valid in a slot's request cycle
     - The slot is sent as zeros, frame timing holds and ``sts_tx_underrun`` is set. A word marked as frame start always goes to info slot 0. Unmarked words offered before it are discarded and counted in ``sts_tx_discard``, so the client is realigned within one frame.
   * - Flip outside the array (not built yet)
     - Dropped before the bitmap, error interrupt raised, assertion in simulation.
   * - FEC mode change (not built yet)
     - The transmitter announces the new mode and the switch block in-band in frame row 0, byte 13 (an OTU reserved byte) of every frame, for at least one full multiframe before the switch. Bits 7:6 give the next mode (0 super-FEC, 1 RS, 2 and 3 reserved and ignored), and bits 5:0 the number of blocks from the frame's own block to the switch block, 63 meaning none pending. The transmitter writes this byte like FAS and MFAS, so a client value there is not sent. The receiver switches on the announced block once the announcements of at least 5 of a block's 8 frames agree. In the regenerator the switch decision travels with the block from receive to transmit.
   * - Super-FEC to RS change (not built yet)
     - The first 18 frame rows of the first RS block carry the previous block's parity stream and no RS parity. Their words (info words 0 to 1075 of the block, every word with a lane in frame rows 0 to 17) carry ``m_axis_tuser[1]``, and their 288 RS codewords are counted as uncorrectable.
   * - Reset request on either domain
     - Each reset request is synchronized. Signals that cross between the two reset domains are held from the synchronized request until after release. The internal reset asserts a few clocks after the request, once the crossings are held.
   * - Datapath reset alone
     - Ports stop accepting and driving (see the interface page for the exact cycles). After release the aligner hunts, and decoding starts with the first complete block. Registers, the active FEC mode and bypass keep their values.
   * - Register reset alone (not built yet)
     - Registers return to their defaults. The active FEC mode and bypass hold, and status registers show the active values. Traffic continues.
   * - Both resets together
     - The active FEC mode and bypass are held in flops that are reset only when both resets are asserted together. They then return to super-FEC with bypass off.

Reduced build
-------------

With ```define CGF_SMALL`` the include files select GF(2^5) (x^5+x^2+1), a 16 by 16 array with 15 parity rows and columns and no virtual zeros, 4 solvers and 4 by 4 tiles. This build exists for formal proofs of the decoder core. The frame, lane and schedule constants stay at full size.
