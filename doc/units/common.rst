Common wrappers
===============

The units share a small set of wrappers in ``rtl/common``. Every RAM goes through
``lrc_ram``, every FIFO is an ``lrc_fifo``, the reset input passes through
``lrc_rst_sync``, and both link units use the same CRC blocks. The receive rings
are ``lrc_ring`` instances. All of them run on the core clock with the active-low
asynchronous reset ``rst_n``.

Reset synchronizer
------------------

``lrc_rst_sync`` asserts ``rst_n_out`` as soon as ``rst_n_in`` falls and releases
it after ``STAGES`` rising edges (default 2) with ``rst_n_in`` high.

SECDED
------

``lrc_secded_enc`` and ``lrc_secded_dec`` implement the Hsiao (72,64) code. Data
column *i* of the parity-check matrix is the *i*-th 8-bit value of weight 3 in
increasing order (56 columns), followed by the first eight values of weight 5. A
word shorter than 64 bits (``DATA_BITS``) uses the first columns only. Both
blocks are combinational.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``data``
     - in
     - data word (encoder and decoder)
   * - ``check``
     - out/in
     - 8 check bits
   * - ``data_out``
     - out
     - decoder: data with a single-bit error corrected
   * - ``corrected``
     - out
     - decoder: exactly one bit was wrong (data or check bit)
   * - ``uncorrectable``
     - out
     - decoder: nonzero syndrome that matches no column

``lrc_secded_line`` holds the codeword of one stored line of ``WIDTH`` bits and
is used by ``lrc_ram`` and by each line of ``lrc_ring_pairs``, so both arrays
encode, inject and report in the same way. Word *w* of the line occupies data
bits [64 *w* +: *n*] and check bits [``WIDTH`` + 8 *w* +: 8], where the last
word may be shorter than 64 bits. The write side is combinational. The read
side decodes the codeword read from the array and registers the result, which
is the second cycle of ``RAM_READ_LATENCY``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``write_data``, ``write_code``
     - in/out
     - line and its codeword, in the same cycle
   * - ``flip``
     - in
     - ``single_bit`` flips data bit 0 of ``write_code``, ``double_bit`` flips
       bits 0 and 1
   * - ``read_valid``, ``read_code``
     - in
     - codeword read from the array
   * - ``read_unused``
     - in
     - with ``read_valid``, report zero data, zero flags and no event
   * - ``rvalid``, ``rdata``
     - out
     - corrected line, the cycle after ``read_valid``. ``rdata`` holds until
       the next one
   * - ``uncorrectable``, ``ecc``
     - out
     - one flag per 64-bit word and the ``corrected`` and ``uncorrectable``
       pulses, with ``rvalid``

RAM wrapper
-----------

``lrc_ram`` is a single-port RAM of ``DEPTH`` lines of ``WIDTH`` bits. Writes
are whole lines, with no mask. Each 64-bit word of a line carries its own 8 check
bits. A read returns corrected data ``RAM_READ_LATENCY`` (2) cycles after the
request: the first cycle is the array, the second registers the decoded and
corrected line in ``lrc_secded_line``. A write returns nothing.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``req``, ``write``, ``addr``, ``wdata``
     - in
     - one access per cycle, ``write`` low for a read
   * - ``inject``
     - in
     - one-cycle pulse that corrupts the next line written
   * - ``rvalid``, ``rdata``
     - out
     - read data, 2 cycles after the read request
   * - ``uncorrectable``
     - out
     - one bit per 64-bit word, with ``rvalid``
   * - ``ecc``
     - out
     - ``corrected`` and ``uncorrectable`` pulses, with ``rvalid``

Storage depends on the number of stored bits, DEPTH x (WIDTH + 8 x words):

- Up to 4096 bits, the array is flops inside the wrapper.
- Otherwise it is tiled from ASAP7 ``fakeram7`` macros of one depth, chosen from
  DEPTH: 64 rows (``fakeram7_64x256`` plus ``fakeram7_64x25`` for the remainder),
  128 rows (``fakeram7_128x64``), 256 rows (``fakeram7_256x256`` plus
  ``fakeram7_256x32``, repeated in rows up to 1024 lines) or 2048 rows
  (``fakeram7_2048x39``).

The product arrays map as follows.

.. list-table::
   :header-rows: 1

   * - array
     - lines x bits stored
     - macros
   * - 32 KB in two banks (posted ring, read buffer)
     - 2 x 256 x 576
     - per bank 2 x 256x256 and 2 x 256x32
   * - 32 KB in one bank (replay buffer)
     - 512 x 576
     - 2 rows of 2 x 256x256 and 2 x 256x32
   * - 4 KB transmit posted data
     - 64 x 576
     - 2 x 64x256 and 3 x 64x25
   * - replay index, 16 bits
     - 2048 x 24
     - 1 x 2048x39

Simulation models of these macros are in ``rtl/sim`` (``rtl/sim/sim.f``). They
are for simulation only. Synthesis and layout take the platform's black boxes,
LEF and Liberty files.

Error injection. A pulse on ``inject.single_bit`` flips data bit 0 of word 0 in
the next line written. A pulse on ``inject.double_bit`` flips data bits 0 and 1
of word 0, and wins when both are pulsed. A pulse in the cycle of a write
corrupts that write. The corruption is in the stored codeword, so it shows on
every read of the line until the line is written again.

Register file wrapper
---------------------

``lrc_regfile`` holds tables that are written and read by index in the same
cycle, such as header queues and per-tag fields. It has one write port and one
read port. Read data appears the cycle after ``read`` and holds until the next
read. A read of the row written in the same cycle returns the old contents, so
a caller that needs the new value bypasses it. There is no ECC, as for the
flop tables it replaces. The completion ring adds SECDED around its two
register files itself (see Receive ring), and so does each receive header
queue (``lrc_rx_queue``) around its two banks.

Arrays of at most 4,096 bits are flops. Larger ones are tiled from the
platform's 1R1W register file macros, chosen by depth:

.. list-table::
   :header-rows: 1

   * - Depth
     - Macro
   * - up to 32
     - ``fakeregfile_32x46``
   * - up to 64
     - ``fakeregfile_64x64``
   * - more than 64
     - ``fakeregfile_128x64``, in rows of 128

The completion ring's banks are 256 by 576 bits each, so each is two rows of
nine ``fakeregfile_128x64`` (36 macros for the ring). The write mask of every
macro is tied high. The simulation models in
``rtl/sim`` follow the pins of the platform's Liberty files (separate read and
write clocks, enables and addresses), both clocks on ``clk``.

FIFO
----

``lrc_fifo`` holds ``DEPTH`` entries of type ``T`` in flops. ``in_ready``,
``out_valid`` and ``count`` come straight from flops, and ``out_data`` is a read
mux with a registered select, so no input reaches an output in the same cycle.

- ``in_ready`` is high when the FIFO is not full. It is low in reset and rises in
  the first cycle after reset is released.
- A push into a full FIFO cannot happen, because ``in_ready`` is low.
  ``out_data`` holds while ``out_valid`` is high and ``out_ready`` low.
- ``flush`` empties the FIFO at the next edge and takes priority over a push or
  pop in the same cycle.

CRC lanes
---------

``lrc_crc32_lane`` computes the LCRC (``ECRC`` = 0) or the ECRC (``ECRC`` = 1) of
one packet over the beats that carry it. ``in_dw_mask`` marks the packet DWs of
the beat. The caller leaves out the framing DW and the LCRC DW, so a beat can
carry no packet DW at all (framing token in DW 15, or the LCRC DW alone in the
last beat). Any number of such beats may open a packet, and the header DW of an
ECRC packet gets its variant bits in the first beat that carries packet DWs. The
result is valid exactly ``CRC_LATENCY`` (2) cycles after the beat with
``in_last``, and ``out_crc`` holds until the next result.

- LCRC: seed FFFFFFFFh, then the 16-bit field of four reserved zero bits and
  the sequence number (``in_seq``, sampled with ``in_first``), then every TLP
  byte.
- ECRC: seed FFFFFFFFh, no prefix, Type[0] and EP of header DW0 taken as 1.
- Both use 04C11DB7h, take each byte from bit 0, and output the complemented
  remainder in the bit order of the base specification. ``out_crc[7:0]`` is the
  first byte sent.

Rules for the caller, checked by assertions:

- The DWs of one beat are contiguous.
- After the first beat, packet DWs start at DW 0, and a beat whose DWs end before
  DW 15 is followed only by beats without packet DWs.
- ``in_first`` opens and ``in_last`` closes a packet. One lane carries one packet
  at a time, and a new packet may start in the cycle after ``in_last``.
  ``in_valid`` may drop between beats.
- A packet cut short upstream must be dropped with ``in_abandon``. The lane takes
  the beat of that cycle first and then forgets the open packet, so a new packet
  may start in the next cycle. A dropped packet gives no result, and a result
  already on its way still comes.

The first stage folds the seed into the first DW of the packet and computes a
partial CRC per DW position as if the packet ran to DW 15, then sums them in four
groups. The second stage adds the groups and carries the state through a fixed
512-bit step. For the result it shifts the old state forward and the beat back
over the unused DWs side by side, so neither stage has a serial chain. The
deepest path (group registers to ``out_crc``) is 18 two-input gates in a generic
Yosys mapping, and one lane is about 14,000 such gates.

``lrc_dllp_crc`` is combinational. It computes the DLLP CRC-16 (polynomial
100Bh, seed FFFFh, complemented) over the four body bytes and returns DLLP byte 4
in ``crc[7:0]`` and byte 5 in ``crc[15:8]``, which matches the DLLP model of
cocotbext-pcie.

Receive ring
------------

``lrc_ring`` is a DW-packed ring of ``BYTES`` bytes in 64-byte lines. Even lines
are in one bank and odd lines in the other. Appended DWs collect in a
line-assembly register, and lines are written whole. The DWs of a written line
past the write position are written as zero, so every line in the array has
known data and check bits, also in a gate-level run that starts from unknown
register contents.

The storage comes in two organizations, chosen by ``PAIRS`` together with the
read types ``read_t`` and ``data_t``:

.. list-table::
   :header-rows: 1

   * - ``PAIRS``
     - read types
     - banks
     - used by
   * - 0
     - ``line_read_t``, ``line_data_t``
     - one ``lrc_ram`` (single-port SRAM) per bank. A read returns one line
       and is refused in a cycle that writes its bank
     - posted ring
   * - 1
     - ``pair_read_t``, ``pair_data_t``
     - one ``lrc_regfile`` (1R1W register file) per bank, with SECDED per 64
       bits in ``lrc_ring_pairs``. A read returns two adjacent lines and is
       never refused
     - completion ring

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``wr_valid``, ``wr_data``, ``wr_count``
     - in
     - append 1 to 16 DWs, packed from DW 0
   * - ``wr_ptr``
     - out
     - position of the next appended DW
   * - ``overflow``
     - out
     - the append of this cycle was dropped, or one was since the last commit or rollback
   * - ``commit``, ``commit_ptr``
     - in
     - committed data ends before ``commit_ptr``
   * - ``rollback``
     - in
     - write pointer back to ``committed_ptr``
   * - ``committed_ptr``
     - out
     - end of committed data
   * - ``free_ptr``
     - in
     - the consumer has released every DW before this one
   * - ``rd_req``, ``rd_ready``
     - in/out
     - read one line (or a pair), accepted when ``rd_ready`` is high. ``rd_ready`` is always high with ``PAIRS``
   * - ``rd_data``
     - out
     - line data with per-word uncorrectable flags, 2 cycles after acceptance
   * - ``inject``, ``ecc``
     - in/out
     - as for ``lrc_ram``, applied to the next line written in either bank
   * - ``flush``
     - in
     - every pointer back to zero, appends of that cycle dropped

Pointers are ``ring_ptr_t``: a DW index and a wrap bit above it. A ring of BYTES
uses the low log2(BYTES/4) + 1 bits. The bits above are zero on the outputs and
ignored on the inputs, and ``rd_req.line`` uses its low log2(BYTES/64) bits.

Order within a cycle. The ring applies ``rollback`` first, then the append, then
``commit``. A TLP that failed can be rolled back in the same cycle as the first
DWs of the next one are appended, and a commit may end inside the DWs appended
in its own cycle. ``commit_ptr`` must lie between ``committed_ptr`` and the
write pointer after the append.

Line writes:

- A line is written when the append fills it.
- A line is also written when a commit ends inside it. The assembly register
  keeps the line, so the whole write that follows when it fills is correct
  without a write mask.
- At most two lines are written per cycle. They are adjacent lines, so each bank
  sees at most one write.
- Without ``PAIRS``, a read is accepted when its bank is not written in that
  cycle. Committed data is readable from the cycle after the commit.
- DWs past the write position in a written line are zero. They are replaced
  when the line is written again with more data.

Never passing the consumer. An append is taken only if the ring then holds at
most ``BYTES / 4 - 16`` DWs from ``free_ptr`` on, one line short of full.
Otherwise it is dropped and ``overflow`` is asserted. From then on, every
append is dropped until the next commit or rollback, so the caller must roll
back the TLP that lost data.

The spare line is needed because lines are written whole, also when a commit
ends inside one. With a full ring allowed, the line of the write position
could be the line of ``free_ptr`` one lap on, whose older DWs the consumer
still holds. Writing it would destroy them, and holding the write back would
leave committed DWs outside the RAM while a consumer that reads ahead of its
release (``lrc_axi_in``) may read them. With the spare line the write position
stays more than 15 DWs short of that line, so every line write is made at
once and committed data is in the RAM from the cycle after the commit.

Rollback into an earlier line. After a rollback, appends continue inside the
line that holds ``committed_ptr``, whose committed DWs may already have left the
assembly register. The ring keeps a copy of that line, taken at each commit from
the assembly register or from the last ``HISTORY`` (default 2) lines completed
since the last rollback. A commit that does not end on a line boundary must
therefore end in the line being assembled or in one of those lines, so the
verdict of a TLP may lag its last DW by up to two line boundaries.

Pair reads. A pair read names line L (``rd_req.line``) and returns lines L and
L + 1, wrapping at the ring end, in ``rd_data.data[0]`` and ``rd_data.data[1]``.
The odd bank reads row L/2 and the even bank row L/2 + L[0], so both banks are
read in every access and the two codewords are swapped when L is odd. Each
line of the pair is then decoded and registered by its own
``lrc_secded_line``, which also encodes the writes of the bank with the same
index. The data comes 2 cycles after the request, as with ``lrc_ram``: the
register file registers the row, and the decoded pair is registered. ``rd_req.second`` tells
that the reader uses line L + 1. Without it, line L + 1 is returned as zero,
with zero uncorrectable flags and no ``ecc`` event, because that line may be
stale or never written. ``ecc`` pulses once per read for the lines used.

Writes go through the write port of each register file, so a read is never
refused. They reach the register file a cycle late. Each bank registers the
write, the row and the codeword of its cycle and applies them in the next one.
The write decision of the ring is one of the deepest paths of ``lrc_rx_tl``,
so it drives only that write register. The row and data of each bank follow
from the line at the base position alone. Its own bank takes that line, and
the other bank the line after it, which is the only line that bank can be
written with in that cycle.

A register file returns the old row when the same row is written in the
cycle of the read, so a read finds there only the lines the ring wrote two or
more cycles before. A line committed in the cycle of the read or the cycle
before is not yet in it, and a commit rewrites the line that still holds
older committed DWs. Each bank therefore keeps its
last two writes, the pending one and the one being made, and registers the
row it reads. In the data cycle the row read is compared with both, and the
newer matching write is taken instead of the register file. A pair read thus returns the lines as
written at the end of its own cycle. Every compare is made from registers.

Error injection with ``PAIRS`` corrupts the next line written, in the bank it
is written to, as in ``lrc_ram``.

Assertions check the pointer order (free, committed, write within the ring
less its spare line), the commit range and line, that neither a completed line
nor a line written at a commit meets unreleased DWs of its previous lap,
that the row and data of each bank are those of the line written there,
that at most one ``lrc_ram`` bank returns data per cycle, and that a pair read
returns its data 2 cycles later with events only while data is valid.

Verification
------------

``dv/unit/common/test_common.py`` runs every test below with assertions on, from
random initial state, on fixed seeds. Expected values come from Python models
written from this section, or from ``zlib``, not from the RTL. The lane output
equals ``zlib.crc32`` of the same bytes (the sequence number prefix included for
the LCRC), because both take each byte from bit 0 and complement the result.

.. list-table::
   :header-rows: 1

   * - block
     - test
   * - SECDED, 64 and 16 data bits
     - encoder against the Python matrix, every single-bit flip of the codeword
       corrected, 120 sampled double-bit flips per word flagged
   * - ``lrc_dllp_crc``
     - 2000 random bodies against a bit-serial CRC-16, and ACK, NAK and FC DLLPs
       packed by cocotbext-pcie
   * - ``lrc_crc32_lane``, LCRC and ECRC
     - 600 packets of 1 to 79 DWs at random offsets, with stalls, empty first and
       last beats and noise outside the mask, against a bit-serial CRC-32, then
       300 packets that open with two or three empty beats in a row, against
       the CRC-32 of Python's ``zlib``, then 600 packets with about 30 % of
       those that span two or more beats cut by ``in_abandon``, on the last
       beat sent or in a later cycle, and further pulses with no packet open
   * - ``lrc_fifo``, depth 4 and 5
     - 15,000 cycles of random push, pop and flush against a Python queue
   * - ``lrc_ram``
     - random reads and writes and single and double error injection, on flops
       (16 x 64), two rows of 256-deep macros (512 x 512), the 2048-deep macro
       (2048 x 24) and the 128-deep macro (128 x 100)
   * - ``lrc_ring``, 1 KB and 32 KB, single lines and pairs
     - 12,000 cycles of random appends, commits and rollbacks against a Python
       model, with a consumer that reads and checks every committed DW up to
       ``committed_ptr`` and releases at most a line at a time behind its
       reads, like ``lrc_axi_in`` waiting for B. Required are drops at the
       spare line, reads that end within a line of the fill limit while the
       oldest DWs are held, commits into completed lines and a flush. With
       pairs the consumer checks both lines, no read is refused, and more
       than ten reads hit a row written in the same cycle and more than five
       one written in the cycle before. Then single and double error
       injection, with pairs also on an unused and a used second line, and
       60 short appends (some after a rollback) whose lines must read back
       zero past the data. Last, ``fill_to_limit_one_lap_ahead`` fills the
       ring as far as it takes data with the oldest line released to 1, 4 or
       15 DWs, and reads every committed line back, the newest last. Every
       DW must read as written, and every append must be taken exactly when
       it fits one line short of the ring
