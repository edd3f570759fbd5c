Pulsatilla-LDPC interface
=========================

Pulsatilla-LDPC (``pls_ldpc_top``) takes a job descriptor for one codeword, issues reads to the
channel sequencer, takes the sense packets it returns, and ends every job with exactly one
completion. Data is released on the data-out stream only after a zero syndrome and a passing
CRC-32C. This note gives what is seen at the ports and registers, which is all a testbench or a
reference model needs. The code, the units and the decoder arithmetic are in the architecture
notes of this folder.

The block has one clock (``clk``) and one synchronous, active-low reset (``rst_n``). Every
valid/ready port follows the AXI rules: valid never waits for ready, and payload and valid hold
until the handshake. Widths below are for the full-size build (Z = 256). ``Z``, ``NUM_CORES``
and ``BF_ENGINES`` (1 or 2) are top-level parameters.

Ports
-----

Clock, reset and register port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================== ====== ===== ==========================================================
Port                 Dir    Width Meaning
==================== ====== ===== ==========================================================
``clk``              in     1     the only clock
``rst_n``            in     1     synchronous reset, active low, seen by the block one
                                  cycle after the port (see Reset)
``s_axil_aw*``       in/out 13    write address channel (awvalid, awready, awaddr)
``s_axil_w*``        in/out 32    write data channel (wvalid, wready, wdata, wstrb)
``s_axil_b*``        in/out 2     write response (bvalid, bready, bresp)
``s_axil_ar*``       in/out 13    read address channel (arvalid, arready, araddr)
``s_axil_r*``        in/out 32    read data channel (rvalid, rready, rdata, rresp)
``irq``              out    1     level, high while ``ERROR & IRQ_ENABLE`` is nonzero
==================== ====== ===== ==========================================================

The register port is AXI4-Lite with 32-bit data and a 13-bit byte address. Addresses are word
aligned and the two low address bits are ignored. The port serves one write and one read at a
time. AW and W may arrive in either order or together. The write takes effect in the cycle after
the later of the two handshakes, and BVALID rises one cycle after that. RVALID rises two cycles
after the AR handshake, because the address is registered before the read select. A read of the
retry table or its extension window takes one cycle more, and it waits while the sequencer reads
the table for a read request or a word-1 write stores an entry (see Retry table).

``WSTRB`` selects the bytes written in every register and table entry, the W1C bits of ERROR
included. The retry table and its extension window take only full-word writes. A write there with
``WSTRB`` other than ``1111`` changes nothing and returns SLVERR.

Job descriptors
~~~~~~~~~~~~~~~

================ ==== ===== =================================================
Port             Dir  Width Meaning
================ ==== ===== =================================================
``s_job_valid``  in   1
``s_job_ready``  out  1     low while the block is in reset (see Reset), while
                            CONTROL.ENABLE is 0 and while the 4-entry new-job
                            queue is full
``s_job_tag``    in   6     job tag, 64 tags
``s_job_die``    in   5     die, 0 to 31
``s_job_block``  in   16    block
``s_job_page``   in   12    page
``s_job_cw``     in   3     codeword index in the page, 0 to 7
``s_job_class``  in   2     block class, selects one of four retry tables and
                            the job's cell mode (CLASS_MODE)
``s_job_ns``     in   5     namespace index, selects the job's codeword format
                            (NS_FORMAT)
================ ==== ===== =================================================

Completions
~~~~~~~~~~~

================ ==== ===== ===================================================================
Port             Dir  Width Meaning
================ ==== ===== ===================================================================
``m_cpl_valid``  out  1
``m_cpl_ready``  in   1
``m_cpl_tag``    out  6     job tag
``m_cpl_status`` out  2     0 OK, 1 ERASED, 2 UNCORRECTABLE, 3 READ_ERROR
``m_cpl_step``   out  2     0 sticky, 1 retry, 2 soft, 3 rebuild (the step of the last read)
``m_cpl_reads``  out  11    read requests issued for the job, member reads included
``m_cpl_flips``  out  16    corrected bits of the released codeword, saturating
================ ==== ===== ===================================================================

Read requests
~~~~~~~~~~~~~

==================== ==== ===== ===========================================================
Port                 Dir  Width Meaning
==================== ==== ===== ===========================================================
``m_rd_valid``       out  1
``m_rd_ready``       in   1
``m_rd_id``          out  8     read ID, {generation[1:0], tag[5:0]}
``m_rd_die``         out  5     die to read (a member die for a rebuild member)
``m_rd_block``       out  16
``m_rd_page``        out  12
``m_rd_cw``          out  3
``m_rd_soft``        out  1     0 hard read (one sense), 1 soft read (seven senses)
``m_rd_soft_delta``  out  8     soft step of a soft read, SOFT_DELTA for a TLC job and
                                SOFT_DELTA_QLC for a QLC job, 0 for a hard read
``m_rd_offsets``     out  120   read level k+1 offset at bits [8k+7:8k], signed DAC steps,
                                levels 1 to 15. Levels 8 to 15 are zero for a TLC job
``m_rd_mode``        out  1     the job's cell mode, 0 TLC, 1 QLC
``m_rd_fmt``         out  1     the job's codeword format, 0 4 KiB, 1 2 KiB, also on the
                                soft read and the member reads of the job
==================== ==== ===== ===========================================================

The block does not interpret the page number. The channel sequencer decides from
``m_rd_mode`` and ``m_rd_page`` which read levels a page is sensed at, and for a soft read it
applies the soft step to each of them (see Sense data contract).

Sense data in
~~~~~~~~~~~~~

===================== ==== ===== =============================================================
Port                  Dir  Width Meaning
===================== ==== ===== =============================================================
``s_sense_tvalid``    in   1
``s_sense_tready``    out  1
``s_sense_tdata``     in   Z     one circulant column per beat, bit j = codeword bit col*Z + j
``s_sense_tlast``     in   1     last beat of a sense packet (beat 145, or beat 72 for a
                                 2 KiB read)
``s_sense_tuser``     in   11    [7:0] read ID {generation, tag}, [10:8] sense index 0 to 6
===================== ==== ===== =============================================================

Decoded data out
~~~~~~~~~~~~~~~~

==================== ==== ===== ===========================================================
Port                 Dir  Width Meaning
==================== ==== ===== ===========================================================
``m_data_tvalid``    out  1
``m_data_tready``    in   1
``m_data_tdata``     out  Z     columns 0 to 129 of the released codeword (0 to 64 for
                                2 KiB), one per beat
``m_data_tlast``     out  1     beat 129 (beat 64 for 2 KiB)
``m_data_tid``       out  6     job tag, on every beat
``m_data_tuser``     out  6     job tag, on every beat (equal to TID)
==================== ==== ===== ===========================================================

Write path
~~~~~~~~~~

=============== ==== ===== ==============================================================
Port            Dir  Width Meaning
=============== ==== ===== ==============================================================
``s_wr_tvalid`` in   1     information beats in
``s_wr_tready`` out  1
``s_wr_tdata``  in   Z     information column, one per beat, columns 0 to 129 (0 to 64)
``s_wr_tlast``  in   1     last beat of a codeword (beat 129, or 64 for 2 KiB)
``s_wr_tuser``  in   5     namespace index, read at the first beat of a codeword
``m_wr_tvalid`` out  1     codeword beats out
``m_wr_tready`` in   1
``m_wr_tdata``  out  Z     codeword column, one per beat, columns 0 to 145 (0 to 72)
``m_wr_tlast``  out  1     last beat of a codeword (beat 145, or 72 for 2 KiB)
``m_wr_tuser``  out  2     [0] format of the codeword on every beat, [1] framing error on
                           the TLAST beat (see Write-path encoder)
=============== ==== ===== ==============================================================

The write path is described under Write-path encoder below.

Registers
---------

Every register is 32 bits. Bits not listed read as zero and ignore writes. The addresses outside
the map are 0x060 to 0x0FC, 0x280 to 0x3FC and 0x1400 to 0x1FFC. A read there returns zero
with SLVERR, and a write changes nothing and returns SLVERR. Every mapped address answers OKAY,
except a write with a partial strobe to the retry table or its extension window. A write to a read-only register is ignored.
The statistics space runs from 0x800 to 0xFFC. Its unlisted addresses read zero, ignore writes
and answer OKAY.

==================== ================= ====== =========== ============================================
Register             Address           Access Reset       Fields
==================== ================= ====== =========== ============================================
ID                   0x000             RO     0x504C5312  block "PLS" [31:8], version MAJOR [7:4],
                                                          MINOR [3:0], version 1.2
CAPABILITY           0x004             RO     build       see below
CONTROL              0x008             RW     build       ENABLE [0], SOFT_EN [1], REBUILD_EN [2],
                                                          CRC_INSERT [3]
STATUS               0x00C             RO     0           active jobs [6:0], 0 to 64, CLASS_ACTIVE
                                                          [11:8], bit c set while a job of class c
                                                          is active
ERROR                0x010             W1C    0           DUP_TAG [0], STRAY [1], WRITE_FRAMING [2],
                                                          NO_READ_ID [3]
IRQ_ENABLE           0x014             RW     0           one enable per ERROR bit [3:0]
STRAY_COUNT          0x018             RC     0           dropped packets [15:0], saturating
DUP_TAG              0x01C             RO     0           tag of the last duplicate descriptor [5:0]
DECODE               0x020             RW     0x00010314  MAX_ITER [5:0], STALL_ITERS [11:8],
                                                          OFFSET [17:16]
SYN_CEILING          0x024             RW     1024        syndrome weight ceiling [15:0]
ERASED_THRESHOLD     0x028             RW     256         zero-count threshold [15:0]
RETRY                0x02C             RW     0x0000061F  RETRY_LIMIT [4:0], SOFT_DELTA [15:8]
READ_TIMEOUT         0x030             RW     0x00100000  counted cycles [31:0], 0 means 2^32 - 1
STRIPE_MASK          0x034             RW     0xFFFFFFFF  one bit per die [31:0]
ID_RETIRE            0x038             WO     none        tag [5:0], reads zero
BF_CONFIG            0x03C             RW     0x01AF0801  BF_ENABLE [0], BF_MAX_ITER [12:8],
                                                          BF_WEIGHT_LIMIT [31:16]
BF_THRESHOLD_W4      0x040             RW     0x006DB6DC  thresholds of columns 0 to 129 [23:0]
BF_THRESHOLD_W3      0x044             RW     0x006DB6DB  threshold of column 130 [23:0]
BF_THRESHOLD_W2      0x048             RW     0x00499493  thresholds of columns 131 to 145 [23:0]
BF_DECODES           0x04C             RC     0           BF decodes started [31:0], saturating
BF_FALLBACKS         0x050             RC     0           BF decodes sent on to a core [31:0],
                                                          saturating
CLASS_MODE           0x054             RW     0           cell mode of class c in bit c [3:0], 0 TLC,
                                                          1 QLC
SOFT_QLC             0x058             RW     0x00000002  SOFT_DELTA_QLC [7:0]
NS_FORMAT            0x05C             RW     0           codeword format of namespace n in bit n
                                                          [31:0], 0 4 KiB, 1 2 KiB
STICKY[d]            0x100 + 4d        RW     0           retry entry [4:0] of TLC jobs, die d = 0
                                                          to 31
STICKY_QLC[d]        0x180 + 4d        RW     0           retry entry [4:0] of QLC jobs, die d = 0
                                                          to 31
LLR[t][b]            0x200 + 32t + 4b  RW     default     LLR [4:0], table t = 0 to 3, bin b = 0 to 7
RETRY_ENTRY[c][e]    0x400 + 256c + 8e RW     0           two words, class c = 0 to 3, entry 0 to 31
STATS_CONTROL        0x800             RW     0x00000A02  BIN_SHIFT [3:0], INTERVAL_SHIFT [12:8]
STATS_SEQUENCE       0x804             RO     0           snapshots taken [31:0], wraps
STATS_COUNT          0x808             RO     0           codewords in the snapshot [31:0]
STATS_MIN            0x80C             RO     0           least error weight [15:0]
STATS_MAX            0x810             RO     0           greatest error weight [15:0]
STATS_SUM            0x814             RO     0           sum of error weights [31:0], saturating
STATS_MEAN           0x818             RO     0           mean error weight [31:0], 8 fraction bits
STATS_RAW_BER        0x81C             RO     0           raw BER estimate [31:0], 32 fraction bits
STATS_HIST[b]        0x840 + 4b        RO     0           codewords in bin b = 0 to 15 [31:0],
                                                          saturating
RETRY_EXT[c][e]      0x1000 + 256c     RW     0           two extension words of RETRY_ENTRY[c][e],
                     + 8e                                 levels 8 to 15
==================== ================= ====== =========== ============================================

RC means that a write of any value clears the register.

CAPABILITY
~~~~~~~~~~

========== ===== ==========================================================
Field      Bits  Value
========== ===== ==========================================================
SOFT       0     1 unless the build defines ``PLS_NO_SOFT``
REBUILD    1     1 unless the build defines ``PLS_NO_REBUILD``
NUM_CORES  7:4   number of decoder cores, 1 to 4
Z          17:8  circulant size, 256 or 64
BF_ENGINES 21:18 number of bit-flipping engines, 1 or 2
SOFT_QLC   22    1, QLC soft reads take SOFT_DELTA_QLC (every build)
FORMAT_2K  23    1, 2 KiB codewords selected per namespace (every build)
========== ===== ==========================================================

CONTROL
~~~~~~~

ENABLE resets to 0 and CRC_INSERT to 1. While ENABLE is 0 the descriptor port is not ready.
Jobs already accepted go on and complete. SOFT_EN and REBUILD_EN allow the soft step and the
rebuild step. They reset to 1 where the build has the path, and in a build without it the
matching bit reads 0 and ignores writes. SOFT_DELTA, SOFT_DELTA_QLC and STRIPE_MASK stay writable in every
build. CRC_INSERT selects whether the encoder writes the CRC field.

========================================== ==============
Build                                      CONTROL reset
========================================== ==============
default                                    0x0000000E
``PLS_NO_SOFT``                            0x0000000C
``PLS_NO_REBUILD``                         0x0000000A
hard-only (both defines)                   0x00000008
========================================== ==============

STATUS
~~~~~~

A job counts in the active count, and sets the CLASS_ACTIVE bit of its block class, from the
cycle after its descriptor handshake up to and including the cycle of its completion handshake.
A duplicate descriptor changes neither. A read of STATUS returns the value held in the cycle
after its AR handshake, so a read handshaken in cycle A counts every job whose descriptor
handshake came in A or earlier and whose completion handshake comes in A + 1 or later.

ERROR and the counters
~~~~~~~~~~~~~~~~~~~~~~

Each ERROR bit is set by hardware and cleared by writing 1 to it. When hardware sets a bit in
the cycle that firmware clears it, the bit stays set. ``irq`` is decoded from ERROR and
IRQ_ENABLE as they are held, without a register of its own (see When settings are sampled).

=============== ===================================================================
Bit             Set when
=============== ===================================================================
DUP_TAG         a descriptor arrives with a tag that is still active
STRAY           a sense packet is dropped because it matches no outstanding read
WRITE_FRAMING   a write-path input TLAST is not on the last information beat of the format
NO_READ_ID      a read found no usable read ID for its tag
=============== ===================================================================

A bit reads as 1 for every read handshaken in or after the cycle given, until it is cleared:
DUP_TAG the cycle after the descriptor handshake, STRAY the handshake of the dropped packet's
first beat, WRITE_FRAMING the second cycle after the handshake of the offending input beat,
NO_READ_ID a cycle after the end of the job's previous read (after its descriptor handshake, for
its first read) and no later than the first cycle in which its completion is presented. The
DUP_TAG register and STRAY_COUNT change with their bit.

STRAY_COUNT is 16 bits wide. It counts the packets that set STRAY (a packet that fails its
read by its sense index is not counted) and stops at 0xFFFF. A write clears it, whatever its
strobes. When a packet is dropped in the cycle of the clearing write, the count reads 1
afterwards. DUP_TAG holds the
tag of the most recent duplicate descriptor.

DECODE, thresholds and retry control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ======= ======= =====================================================
Field            Bits    Reset   Meaning
================ ======= ======= =====================================================
MAX_ITER         5:0     20      iteration limit of a decode, 0 acts as 1
STALL_ITERS      11:8    3       stop after this many iterations of unchanged syndrome
                                 weight, 0 turns the stall rule off
OFFSET           17:16   1       min-sum offset
SYN_CEILING      15:0    1024    a hard read above this weight is not decoded
ERASED_THRESHOLD 15:0    256     a read with at most this many zeros is erased
RETRY_LIMIT      4:0     31      most retry-walk reads after the sticky read
SOFT_DELTA       15:8    6       soft sense step of TLC jobs, unsigned DAC steps
SOFT_DELTA_QLC   7:0     2       soft sense step of QLC jobs, unsigned DAC steps (SOFT_QLC)
================ ======= ======= =====================================================

The reset values of OFFSET, STALL_ITERS, SOFT_DELTA, SOFT_DELTA_QLC and the LLR tables come from the
decoder tuning on the reference model (``make fer``). The register header, the model and this
table hold the same values.

MAX_ITER and STALL_ITERS count iterations of the codeword's own code, which has 16 layers for
a 4 KiB codeword and 8 for a 2 KiB one. A decode converges on a full pass of clean layers of
that code, 16 or 8 in a row.

The syndrome weight of a read is the number of unsatisfied checks of its sense-0 bits, 0 to
16 x Z for a 4 KiB read and 0 to 8 x Z for a 2 KiB read. The zero count is the number of bits
read as 0 over the columns of the read's format in sense 0, 146 or 73.

Bit-flipping registers
~~~~~~~~~~~~~~~~~~~~~~

================ ======= ========== =========================================================
Field            Bits    Reset      Meaning
================ ======= ========== =========================================================
BF_ENABLE        0       1          eligible hard decodes go to a BF engine first
BF_MAX_ITER      12:8    8          iteration limit of an engine decode, 0 acts as 1
BF_WEIGHT_LIMIT  31:16   431        largest syndrome weight of a 4 KiB read sent to an engine,
                                    halved for a 2 KiB read (see Codeword formats)
BF_THRESHOLD_W4  23:0    0x6DB6DC   4 3 3 3 3 3 3 3, columns of weight 4 (0 to 129)
BF_THRESHOLD_W3  23:0    0x6DB6DB   3 3 3 3 3 3 3 3, column 130
BF_THRESHOLD_W2  23:0    0x499493   3 2 2 2 1 3 2 2, columns 131 to 145
================ ======= ========== =========================================================

Each threshold register holds eight 3-bit thresholds. Iteration i of an engine decode uses bits
3m + 2 to 3m with m = (i - 1) mod 8, so iteration 1 uses bits 2:0. The engine's flip rule, its
schedule and the reasons for these reset values are in the architecture notes, section
Bit-flipping decoder, and the reference model follows them bit for bit.

BF_DECODES counts the decodes given to an engine and BF_FALLBACKS the engine decodes that went
on to a core, of both kinds (see Bit-flipping decodes below). Both stop at 0xFFFFFFFF and are
cleared by a write of any value with any strobes. A decode is counted in the cycle after the
engine takes the request, and up to three fallbacks can be counted in one cycle. Events counted
in the cycle of a clearing write are added after the clear, so the register then reads the
number of events of that cycle.

LLR tables
~~~~~~~~~~

Each entry is a 5-bit two's complement LLR in bits 4:0. A positive LLR means bit 0. Writing
``10000`` (-16) stores ``10001`` (-15), so channel values stay within -15 to +15. A decode of a
read uses the table whose number is the retry class of the read's entry. A hard read uses
bins 0 and 7 only. Every table resets to the values below.

=== ==== === === === === === === ===
Bin 0    1   2   3   4   5   6   7
=== ==== === === === === === === ===
LLR +8   +5  +3  +1  -1  -3  -5  -8
=== ==== === === === === === === ===

Retry table
~~~~~~~~~~~

Each of the 4 block classes has 32 entries, and each entry spans two words.

====== ========= =====================================================
Word   Bits      Field
====== ========= =====================================================
0      7:0       offset of read level 1, signed
0      15:8      offset of read level 2
0      23:16     offset of read level 3
0      31:24     offset of read level 4
1      7:0       offset of read level 5
1      15:8      offset of read level 6
1      23:16     offset of read level 7
1      25:24     retry class, selects the LLR table
====== ========= =====================================================

A write to word 0 goes to a staging register that is shared by the whole table. A write to
word 1 stores the staged word 0 and word 1 together into the entry that word 1 addresses, so a
read request never sees half an entry. Firmware writes word 0 and then word 1 of the same entry.
Reads return the stored entry, never the staging register, and bits 31:26 of word 1 read as
zero. When a read request takes an entry is given under When settings are sampled.

Levels 8 to 15 of each entry, which only QLC jobs use, sit in a separate window of two
extension words per entry.

====== ========= =====================================================
Word   Bits      Field
====== ========= =====================================================
0      7:0       offset of read level 8, signed
0      15:8      offset of read level 9
0      23:16     offset of read level 10
0      31:24     offset of read level 11
1      7:0       offset of read level 12
1      15:8      offset of read level 13
1      23:16     offset of read level 14
1      31:24     offset of read level 15
====== ========= =====================================================

A write to either extension word goes to an extension staging register of its own, which is
shared by the whole table like the word-0 staging register. The word-1 write of RETRY_ENTRY
stores the two staged extension words with the entry that it addresses, in the same write as
levels 1 to 7 and the retry class, and then clears the extension staging, so a read request sees
all fifteen levels of one stored entry, never a mix of two. The word-0 staging register keeps
its value, as in release 1.0. A write with a partial strobe to either window changes neither an
entry nor a staging register. An entry written in the release 1.0 way (word 0, then word 1) therefore gets
zero levels 8 to 15, and extension words that no word-1 write follows change no entry. QLC
firmware writes extension word 0, extension word 1, word 0 and then word 1 of the same entry.
Extension words that no word-1 write has followed yet are stored by the next word-1 write of
any entry, a write in the release 1.0 way included, so firmware writes them directly before the
entry they belong to.
The address of an extension write only selects which of the two staging words it fills. A read
of RETRY_EXT returns the levels stored with the entry, never the staging. An entry that has not
been written since reset reads zero in both windows (zero offsets and retry class 0), and reset
clears every staging register.

A register read of either window takes its entry from the table later than a read of another
register takes its value. With R the cycle in which RVALID rises, it returns the entry as stored by every word-1 write whose
later handshake came before cycle R - 3, and by none later. The read waits in every cycle in
which the sequencer reads the table or a word-1 write of any entry takes effect, so RVALID rises
3 to 6 cycles after the AR handshake (see Bounded waits). A word-1 write handshaken in the cycle
of the AR handshake or earlier is therefore always seen, unlike a write to another register in
that cycle, and whether one handshaken after it is seen depends on the wait, which R shows. A
word-1 write whose later handshake comes in R - 3 cannot occur, because its store would delay
the read, so the rule reads the same with R - 2.

Sticky table and ID_RETIRE
~~~~~~~~~~~~~~~~~~~~~~~~~~

STICKY[d] holds die d's last good retry entry of TLC jobs, where their ladder starts, and
STICKY_QLC[d] that of QLC jobs. Hardware writes one entry at each event below, also when the
value is unchanged. The write is made in one cycle after the port event A of its row and before
the port event B. A hardware write to one table never changes the other, so jobs of different
modes on one die never share an entry.

+----------------------+--------------------------------+----------------------------------------+
| Event                | Entry written                  | A and B                                |
+======================+================================+========================================+
| OK completion of a   | the job's die in the table of  | A is the handshake of the job's last   |
| job at the sticky,   | the job's mode, set to the     | data-out beat, and B the first cycle   |
| retry or soft step   | entry of the released read     | in which the job's completion is       |
|                      | (the centre entry at the soft  | presented on ``m_cpl_valid``           |
|                      | step)                          |                                        |
+----------------------+--------------------------------+----------------------------------------+
| a rebuild member     | the member die in the table of | A is the TLAST handshake of the last   |
| that passes          | the parent's mode, set as for  | sense packet of the member's last      |
|                      | a job                          | read, and B the first cycle in which   |
|                      |                                | the next member's first read request   |
|                      |                                | or the parent's completion is          |
|                      |                                | presented                              |
+----------------------+--------------------------------+----------------------------------------+

The rebuilt codeword writes nothing, so the job's own die keeps its entry. A member's write
stands whatever the job's status, also when a later member or the final release check makes the
job UNCORRECTABLE, or a later member's read ends it READ_ERROR.

Hardware makes at most one sticky write per cycle, and an entry keeps the last value written.
The writes of two jobs are made in the order in which their completions are presented, so after
two such completions of one die and mode the entry holds the value written by the later one. A
member's write comes before its parent's completion, and its order against the writes of other
jobs is free.

A job or member starts from the value that its entry holds in one cycle of its start window
(see When settings are sampled), with every hardware write made before that cycle. A hardware
write inside the window may or may not be seen, and with two writes inside it the start entry
may be the value before, between or after them. A job of the same die and mode whose descriptor
is handshaken in or after cycle B of a write therefore starts from that write's entry or from
that of a later write, by hardware or firmware.

Firmware can write the same entry around a hardware write. When a firmware write to that die of
that table takes effect in the cycle of the hardware write, the hardware value is kept and the
firmware write is lost (its response is still OKAY). At the ports this gives, with A and B of
the hardware write:

========================================== ================================
Later handshake of the firmware write      Entry afterwards
========================================== ================================
cycle A or earlier                         the hardware value
cycle B - 1 or later                       the firmware value
between A and B - 1                        either, the order is free
========================================== ================================

A firmware write to the other table, or to another die, takes effect as usual.

A write to ID_RETIRE makes every abandoned read ID of that tag usable again. The tag is taken
from bits 5:0, the write acts only when ``WSTRB[0]`` is set, and the retire takes effect one
cycle after the write does. A read of that tag that is abandoned in the same cycle keeps its count of
packets due, so its generation stays held. Firmware writes ID_RETIRE
only after the channel sequencer has confirmed that every packet it sent for those reads has
completed its TLAST handshake. A packet whose first beat is presented but not yet taken (TREADY
low) still counts as remaining, because it is looked up against whatever read holds its ID
when TREADY rises. A read that is outstanding for the tag is not affected.

When settings are sampled
~~~~~~~~~~~~~~~~~~~~~~~~~

A write takes effect in the cycle after the later of its AW and W handshakes. A unit that
samples a setting in cycle S therefore sees every write whose later handshake came before S, and
no write handshaken in S or later. A register read samples in the cycle of its AR handshake by
the same rule, except a read of the retry table (see Retry table). A value once sampled stays
with the read, decode, job or codeword that took it, whatever is written later.

In the table, H is the cycle of a write's later handshake. Where the sampling cycle can be seen
at a port, the table gives it exactly. Where it lies inside the block, the table gives a window
instead: a write handshaken at or before the window's start is seen, a write handshaken at or
after its end is not, and a write in between may give either value. These cycles depend on the
sequencer's arbitration, the decode time and the queues, which the ports do not show.

============================= ============================== ============================================
Setting                       Sampled                        Write handshaken in cycle H
============================= ============================== ============================================
ENABLE                        every cycle, by                ``s_job_ready`` follows the new value from
                              ``s_job_ready``                cycle H+1, so a descriptor handshaken in H+1
                                                             sees it and one in H does not
CLASS_MODE                    the bit of the job's class, at seen if H < D, so a descriptor handshaken
                              the descriptor handshake,      in H+1 takes the new mode and one in H the
                              cycle D                        old
NS_FORMAT                     the bit of the job's           see Codeword formats
                              namespace at the descriptor
                              handshake, and the bit of a
                              written codeword's namespace
                              at its first beat
CRC_INSERT                    at the handshake of beat 0 of  seen if H < F
                              a codeword on ``s_wr``, cycle
                              F
retry entry, SOFT_DELTA,      the entry's offsets (levels 1  seen if H < R-2, so H = R-3 is the last
SOFT_DELTA_QLC                to 15) and retry class and     cycle seen. ``m_rd_valid`` is always low in
                              the soft step of the job's     R-1. An entry is written by its word-1 write,
                              mode together, in cycle R-2,   extension levels included
                              where R is the cycle in which
                              ``m_rd_valid`` rises with the
                              request
READ_TIMEOUT                  in cycle T-3, where T is the   seen if H < T-3
                              read request's handshake
start entry                   the die's entry in the sticky  window from the descriptor handshake to the
                              table of the job's mode, when  cycle in which the job's first read request
                              the sequencer starts the job.  is presented on ``m_rd_valid``. For a
                              For a member, the member       member, from the TLAST handshake of the last
                              die's entry in the table of    sense packet of the read before it (the
                              the parent's mode, when the    parent's last read for the first member, the
                              sequencer starts the member    previous member's last read for the others)
                                                             to the member's first read request. Hardware
                                                             writes are given under Sticky table and
                                                             ID_RETIRE
SYN_CEILING, ERASED_THRESHOLD together, when the sequencer   window from the TLAST handshake of the
                              takes the result of the read's read's sense-0 packet to the first cycle in
                              sense 0                        which the read's outcome is presented at a
                                                             port (the job's next read request, its first
                                                             data-out beat or its completion)
decode settings               MAX_ITER, STALL_ITERS, OFFSET, window from the TLAST handshake of the
                              the LLR table of the read's    read's last sense packet (sense 0 hard,
                              retry class and every          sense 6 soft) to the first cycle in which
                              BF_CONFIG and BF_THRESHOLD     the read's outcome is presented at a port
                              field, together, when the
                              dispatcher takes the decode
                              request, and kept through a
                              fallback
RETRY_LIMIT                   when the sequencer decides     window from the TLAST handshake of the
                              that a sticky or retry read    failed read's last sense packet to the first
                              failed                         cycle in which the job's next read request
                                                             or its completion is presented
SOFT_EN                       when the sequencer decides     window as for RETRY_LIMIT
                              that the walk's last read
                              failed
REBUILD_EN, STRIPE_MASK       together, when the sequencer   window as for RETRY_LIMIT
                              decides that the last step
                              before rebuild failed
STATS_CONTROL                 when the codeword is counted,  window from the handshake of the codeword's
                              after its last data beat (a    last data beat to the first cycle in which
                              stripe member: when it is      the job's completion is presented. A write
                              added to the accumulator)      seen empties the interval before the
                                                             codeword, which is then counted with the new
                                                             settings. A write not seen comes after the
                                                             count, so it empties an interval that holds
                                                             the codeword, unless the codeword closed a
                                                             snapshot. For a member, the window runs from
                                                             the TLAST handshake of its sense packet to
                                                             the parent's completion
IRQ_ENABLE, ERROR clear       ``irq`` is decoded from the    ``irq`` changes in cycle H+2, in which
                              registers as they are held     BVALID rises for the write
ID_RETIRE                     acts on the read IDs in cycle  a read of the tag issued by the sequencer in
                              H+2                            H+2 or earlier uses the generations before
                                                             the retire. A retire whose B handshake comes
                                                             before the descriptor handshake of the tag's
                                                             next job reaches that job's first read
============================= ============================== ============================================

``irq`` follows ERROR and IRQ_ENABLE one cycle after a read does: ``irq`` in cycle c+1 is
computed from the values that a read handshaken in cycle c returns, for a bit set by hardware
as for a write. READ_TIMEOUT is taken three cycles before the request's handshake, because the
limit passes two registers ahead of the deadline adder to keep the register path off it.

Jobs and completions
--------------------

A descriptor whose tag is not active makes the tag active and starts the ladder. A descriptor
whose tag is active is consumed, sets ERROR.DUP_TAG, writes its tag to DUP_TAG and has no other
effect: it gets no completion and the active job is not disturbed. A tag becomes inactive at
its completion handshake. A descriptor in the same cycle as that handshake sees the tag still
active.

Every accepted job gets exactly one completion. Completions of different jobs come in any
order. A job that releases data has its completion after the handshake of its last data beat.

=============== =============================================================== =======
Status          Event                                                           Step
=============== =============================================================== =======
OK              a read released as read (zero syndrome, CRC passes), or a       of the
                decode whose release check passed, data sent                    read
ERASED          a read whose zero count is at or below ERASED_THRESHOLD         of the
                                                                                read
UNCORRECTABLE   the ladder is exhausted, or a rebuild member failed, or         last
                rebuild is not allowed                                          read
READ_ERROR      a read timed out, a sense packet had the wrong length or the    of the
                wrong sense index, or no read ID was left for the tag           read
=============== =============================================================== =======

A job that ends because no read ID was left reports the step of the read that could not be
issued, and that read is not counted in ``m_cpl_reads``. An UNCORRECTABLE job reports the step
of its last read.

``m_cpl_reads`` counts every read request of the job (a soft read counts once), up to 1,056.
``m_cpl_flips`` is the number of bits in which the released codeword differs from the raw
hard read (sense 0), 0 for a codeword released as read. For a rebuilt codeword it is the sum of
the members' counts, saturating at 0xFFFF. It is 0 when the status is not OK.

The escalation ladder
---------------------

The ladder starts at entry S, read once when the job starts, in the retry table of the job's
block class. S is STICKY[die] for a TLC job and STICKY_QLC[die] for a QLC job. The ladder then
goes through these steps, which are the same in both modes. No job ever has two reads outstanding.

1. Sticky: one hard read at entry S.
2. Retry: hard reads at entries S+1, S+2 and so on, modulo 32, at most RETRY_LIMIT reads.
3. Soft: one soft read at the centre entry, when the build has the soft path and SOFT_EN is 1.
   The centre is the entry whose hard read of this ladder had the lowest syndrome weight, the
   earliest read on a tie. The sticky read counts.
4. Rebuild, when the build has rebuild, REBUILD_EN is 1 and the entry rule below holds.

A soft read is issued only when a soft-plane set and a codeword slot (slot 7 for a rebuild
member) are both free. Jobs that wait for them are served in the order they arrived, rebuild
members first, except that a job passed once by a member is served before the next member (see
Bounded waits). After a ladder with rebuild left out or refused, the job ends UNCORRECTABLE. The
most reads a job can issue are 1 + 31 + 1 = 33 before rebuild and 33 per member, so 1,056 in
all with 31 members.

A soft read always passes through its wait queue, also when a set and a slot are free, so it
is issued a few cycles after the decision that asks for it.

Decision after each read
~~~~~~~~~~~~~~~~~~~~~~~~

A malformed packet ends the job at once, whichever sense it carries. Otherwise a hard read is
decided when its sense-0 result arrives, and a soft read when its sense-6 result arrives, in
both cases from the results of sense 0. The first row that matches applies.

===== ================================================ ========================================
Order Result                                           Action
===== ================================================ ========================================
1     a sense packet of the read was malformed         READ_ERROR, no further read
2     zero count <= ERASED_THRESHOLD                   ERASED, nothing released
3     weight 0 and CRC passes                          release as read, then OK
4     weight 0 and CRC fails                           step failed
5     hard read and weight > SYN_CEILING               step failed, no decode
6     otherwise (weight == SYN_CEILING is decoded)     decode
===== ================================================ ========================================

A 2 KiB job is decided with SYN_CEILING and ERASED_THRESHOLD halved, as given under Codeword
formats.

A decode that converges goes to the release check, which recomputes the syndrome and the CRC on
the exact bits to be released. If both pass, the data is sent and the job completes OK. If
either fails, or the decode stopped at MAX_ITER or on a stall, the step failed. A decode that
goes to a bit-flipping engine first fails its step only on the result of the core that it falls
back to (see Bit-flipping decodes).

A failed step moves on as follows.

============================== =================================================================
Failed step                    Next
============================== =================================================================
sticky read                    retry read at S+1 if RETRY_LIMIT > 0, else soft
retry read n (n = 1, 2, ...)   retry read n+1 if n < RETRY_LIMIT, else soft
soft read                      rebuild
soft not allowed               rebuild
rebuild not allowed            UNCORRECTABLE
============================== =================================================================

An OK completion at the sticky, retry or soft step moves the die's sticky entry, as given
under Sticky table and ID_RETIRE.

Bit-flipping decodes
~~~~~~~~~~~~~~~~~~~~

The block has ``BF_ENGINES`` bit-flipping (BF) engines ahead of the min-sum cores. A decode goes
to an engine first when all of these hold:

* the read is hard,
* the job is not a rebuild member,
* BF_ENABLE is 1,
* the read's syndrome weight is at most BF_WEIGHT_LIMIT (equal goes to an engine), halved for a
  2 KiB codeword as given under Codeword formats.

Soft decodes, member decodes and heavier pages go to a core as before. An eligible decode never
takes a core directly. It waits for a free engine, and waiting eligible decodes are given to
the engines in the order in which they arrived. The ladder does not change, because every
decode still ends its step exactly once:

================================== ===========================================================
Engine result                      Outcome
================================== ===========================================================
converged, release check passes    data sent and the step ends as a passing decode does (OK,
                                   corrected bits against the raw read, sticky entry written)
converged, release check fails     nothing sent, the decode falls back to a core
stopped at BF_MAX_ITER             the decode falls back to a core
================================== ===========================================================

A fallback decodes the same slot, so it issues no read and counts no read in ``m_cpl_reads``.
It goes to a core ahead of every decode request that arrived after it, and its result is
treated as any core result. A BF result that fails the release check therefore never moves the
sticky entry, and it sets no error bit.

Every decode setting is sampled once, in the cycle in which the dispatcher takes the decode
request from the sequencer: MAX_ITER, STALL_ITERS, OFFSET, the LLR table of the read's retry
class, BF_ENABLE, BF_WEIGHT_LIMIT, BF_MAX_ITER and the three threshold rows. The request keeps
these values through its engine decode and its fallback, whatever is written later. In
particular, clearing BF_ENABLE stops no decode that was already taken as eligible, and a
fallback uses the MAX_ITER of its request, not the value at the time of the fallback. The
request is taken a few cycles after its read is decided, and the window within which a write
may or may not reach it is given under When settings are sampled. A decode gets all these
values from the same cycle.

The codeword format travels with the decode request to the engine, to its fallback core and to
the release check. An engine decodes a 2 KiB codeword with the 2 KiB code and the same flip
rule, threshold rows and stop rule, over 8 check rows:

================================ ======================== ========================
Engine decode                    4 KiB                    2 KiB
================================ ======================== ========================
load pass, slot addresses read   0 to 72, 73 cycles       0 to 40, 41 cycles
cycles per iteration (groups)    37                       21
columns, check rows              146, 16                  73, 8
result buffer                    columns 0 to 145         columns 0 to 72
================================ ======================== ========================

A 2 KiB column is held at the bank and address of the 4 KiB column with the same index, so its
73 columns fill bank A addresses 0 to 31 and bank B addresses 0 to 40. Group g still covers
addresses 2g and 2g + 1 of both banks, so groups 16 to 20 carry bank B columns only. The
threshold row of a column follows its weight in the 2 KiB code.

Rebuild
~~~~~~~

Rebuild is entered only if STRIPE_MASK, sampled when the ladder reaches the rebuild step,
contains the job's die and at least one other die. Otherwise the job ends UNCORRECTABLE. The
members are the other dies of the mask, taken in increasing die order. Rebuild serves one job
at a time, and jobs that reach it later wait in order.

Each member runs steps 1 to 3 of the ladder at its own die, under the parent's tag, with the
same block, page and codeword index, starting at the member die's entry in the sticky table of
the parent's mode. Member reads count as the rebuild step. A member that passes is added into
the accumulator (all 146 columns, or columns 0 to 72 of a 2 KiB job, whose members are read in
its format) and writes its die's sticky entry (see Sticky table and
ID_RETIRE). A member that ends ERASED or UNCORRECTABLE fails the rebuild and the job
ends UNCORRECTABLE. A member read that ends in READ_ERROR ends the job READ_ERROR. No further
member is read after a member fails. After the last member the accumulator goes through the release check, and the job completes OK at the
rebuild step or, if the check fails, UNCORRECTABLE.

The stripe's parity page holds the XOR of the stripe's data codewords with its own valid CRC.
With an even number of members the accumulator starts from the codeword of the job's format
whose information bits are zero except the CRC field, which holds K (the CRC-32C of an all-zero
message of 130 x Z - 32 bits, or 65 x Z - 32 bits for a 2 KiB job), together with that
codeword's parity. With an odd number it starts from zero.

The release check of a rebuilt codeword proves that it is a codeword of the code with a valid
CRC, and nothing more. Because the XOR of valid codewords is itself valid, a stripe whose
members do not belong together (a stale or misplaced parity page, for example) rebuilds to
wrong data that passes the check and is released OK. The block cannot detect this. Firmware
must check the metadata of a rebuilt codeword (its logical address, for example) before it
uses the data.

Read IDs
~~~~~~~~

A read ID is {generation, tag}. Each tag has four generations, kept across jobs, and every read
takes the next usable generation after the one last used, in the order g+1, g+2, g+3, g. A
generation is not usable while it belongs to an abandoned read. A read is abandoned when it
times out or fails with packets still due, and the number of its packets still due is recorded.
That number is the read's senses minus those already accepted, so a packet that fails the read
by its sense index is not counted as one of them, and under the sense contract the count never
frees a generation early. Each of those packets that arrives later is dropped and counts the
number down, and the generation becomes usable again at zero or when firmware writes the tag to
ID_RETIRE. A lost packet therefore holds its generation until ID_RETIRE.

A read that finds no usable generation ends the job at once with READ_ERROR and sets
ERROR.NO_READ_ID. No read request is sent for it.

A read ID is outstanding from its request until its last expected packet has been accepted.
After reset the first read of every tag uses generation 0.

Cell modes
----------

Every block class is either TLC or QLC, as set by its bit of CLASS_MODE. A TLC wordline holds
three pages in eight threshold-voltage states, read at levels 1 to 7. A QLC wordline holds four
pages (lower, middle, upper and top) in sixteen states, read at levels 1 to 15. The codeword, the
sense packets, the decoders, the release check and the ladder are the same in both modes. The
mode changes only the read levels that a request carries and the sticky table that the ladder
starts from.

The job tracker takes the mode of the job's class at the descriptor handshake and keeps it with
the job until its completion. Every read request of the job, its soft read and every rebuild
member read included, carries that mode on ``m_rd_mode``, and the job and its members start
from the sticky table of that mode (see The escalation ladder and Rebuild). A QLC job sends
levels 1 to 15 of the entry. A TLC job sends levels 1 to 7 and zero for levels 8 to 15, whatever
the entry holds. With CLASS_MODE at its reset value, firmware of release 1.0, which never writes
it, sees the block of release 1.0.

Each mode has a soft step of its own. A soft read of a TLC job carries SOFT_DELTA and a soft
read of a QLC job SOFT_DELTA_QLC, because QLC states are about half as wide as TLC states and
the outer senses of a TLC step land past the middle of the next QLC state. Firmware of release
1.1 writes RETRY alone, so its QLC soft reads take the reset value of SOFT_DELTA_QLC.

Both modes share every other setting, each with one value for the whole block:

* READ_TIMEOUT, SYN_CEILING, ERASED_THRESHOLD, RETRY_LIMIT, SOFT_EN, REBUILD_EN and STRIPE_MASK
* the decode settings (DECODE, BF_CONFIG and the three BF thresholds)
* the LLR tables, which a decode selects by the retry class of the read's entry in either mode.
  The reset table serves QLC soft reads at the reset value of SOFT_DELTA_QLC, and QLC entries
  can be given a retry class of their own so that their table is tuned apart from TLC
* STATS_CONTROL, the statistics and the error registers

In normal use firmware converts a class only while no job of that class is active. It stops
issuing descriptors of the class, waits until its CLASS_ACTIVE bit in STATUS reads 0, writes the
class's CLASS_MODE bit and its retry entries (both windows for QLC), and writes STICKY_QLC or
STICKY for the dies that will use it. If firmware does not wait, the block still behaves
predictably:

* a job keeps the mode it was accepted with, and a descriptor handshaken after the CLASS_MODE
  write takes the new mode (see When settings are sampled)
* each read uses the entry as it is stored when the request takes it, in the job's mode, so a
  TLC job still sends zero levels 8 to 15
* an entry rewritten in the middle of a job's walk is seen by the job's later reads only

Such a job may then read the wordline at levels meant for the other mode, and it ends with
whatever status its reads give. Nothing else is affected.

Jobs of one die and one mode share one sticky entry, and the order in which they meet it is
given under Sticky table and ID_RETIRE.

The ladder's steps, its read count bound, the read-ID rules and the order in which the sequencer
takes events are the same for TLC and QLC jobs. The mode is one more field that stays with the
job, like its block class. The models that check the ladder and the read-ID protocol by state
enumeration therefore hold for both modes without change.

Codeword formats
----------------

A codeword is either 4 KiB (format 0) or 2 KiB (format 1), chosen per namespace. Both formats
use the same circulant size Z and code rate, one stream beat per column with the same bit order,
and they can be mixed freely in the job table, the buffer, the decoders and every stream port.

============================== ========================== ==========================
Item                           4 KiB, format 0            2 KiB, format 1
============================== ========================== ==========================
base matrix, layers x columns  16 x 146                   8 x 73
codeword bits at Z = 256       37,376                     18,688
user data columns              0 to 127                   0 to 63
metadata columns               128 and 129                64
CRC-32C field                  top 32 bits of column 129  top 32 bits of column 64
parity columns                 130 to 145                 65 to 72
sense packet, ``s_sense``      146 beats, TLAST on 145    73 beats, TLAST on 72
data-out packet, ``m_data``    130 beats, TLAST on 129    65 beats, TLAST on 64
write path in, ``s_wr``        130 beats, TLAST on 129    65 beats, TLAST on 64
write path out, ``m_wr``       146 beats, TLAST on 145    73 beats, TLAST on 72
============================== ========================== ==========================

In both formats the CRC-32C covers every information bit before its field, in column and bit
order, with crc[0] at bit Z - 32 of the field's column.

NS_FORMAT holds one bit per namespace index. A job's format is the bit that ``s_job_ns``
selects, taken at the descriptor handshake, and the job keeps it until its completion. Every
read request of the job carries it on ``m_rd_fmt``, its soft read and every rebuild member read
included, and the job's packets, decodes, release check and data-out packet are all of that
format. The codeword index on ``s_job_cw`` and ``m_rd_cw`` has 3 bits, enough for the eight
2 KiB codewords of a 16 KiB page, and is passed through as given. A codeword on the write path
takes the bit that ``s_wr_tuser`` selects on its first beat, and ``m_wr_tuser`` carries the
format taken (see Write-path encoder).

NS_FORMAT resets to 0, so every job and written codeword is 4 KiB until firmware sets a bit.
Firmware that never writes it sees the packets, statuses and register values of release 1.1,
apart from ID (version 1.2) and CAPABILITY.FORMAT_2K, and ``m_rd_fmt`` and the FMT bit of
``m_wr_tuser`` stay 0.

The format is sampled at two points. With H the cycle of an NS_FORMAT write's later handshake:

=================================== ================================== ==============================
Request                             Format taken                       Write in cycle H
=================================== ================================== ==============================
job descriptor, handshake in cycle  bit ``s_job_ns`` of NS_FORMAT      seen if H < D, so a descriptor
D                                                                      in H + 1 takes the new format
                                                                       and one in H the old
write-path codeword, first beat     bit ``s_wr_tuser`` of NS_FORMAT    seen if H < F, so a codeword
handshaken in cycle F                                                  whose first beat is in H takes
                                                                       the old format
=================================== ================================== ==============================

A write while jobs of the namespace are active changes none of them. Each job keeps the format
it was accepted with on every later read, its soft read and rebuild members included, and only
descriptors handshaken after the write take the new one. In the same way a codeword on the
write path keeps the format of its first beat to its last output beat.

Three settings count checks or bits over the whole codeword, so a 2 KiB job is compared with
each of them shifted right by one. The comparison and its rule at equality are those of a
4 KiB job with the halved value in place of the setting, so an odd setting acts as the even one
below it.

================ ======================== ===================== ===============================
Setting          Compared with            2 KiB job, compared   2 KiB job at the reset value
                                          with
================ ======================== ===================== ===============================
SYN_CEILING      hard syndrome weight     SYN_CEILING >> 1      weight 512 is decoded, 513 is
                 (Decision after each                           not
                 read)
ERASED_THRESHOLD zero count (Decision     ERASED_THRESHOLD >> 1 128 zeros or fewer is erased
                 after each read)
BF_WEIGHT_LIMIT  syndrome weight (Bit-    BF_WEIGHT_LIMIT >> 1  weight 215 goes to an engine,
                 flipping decodes)                              216 does not
================ ======================== ===================== ===============================

A sense packet of the other format's length fails its read as malformed (see Sense data
contract). A statistics interval counts codewords of both formats, and the raw BER of a mixed
interval is given under Statistics.

The write path needs an integration rule of its own. Both 73 and 146 beats are lengths of whole
codewords, and a cut packet can have either length (a 4 KiB write with TLAST on beat 72 gives 73
beats with FMT 0, a 2 KiB write without TLAST on beat 64 gives 65 beats). The buffer manager
must therefore discard every output packet whose TLAST beat has FRAMING set, and must never
judge a packet by its length. It takes the format of a kept packet from FMT (see Write-path
encoder).

Sense data contract
-------------------

The channel sequencer answers each read request with one packet per sense: one for a hard read,
seven for a soft read, in sense index order. Every packet of a read has the length of the
read's format (``m_rd_fmt``), one beat per column, 146 or 73 beats (see Codeword formats). A
packet arrives whole: no beat of another packet comes between its first beat and its TLAST.
Gaps in TVALID within a packet are allowed. Packets of different reads may arrive in any order.
The channel sequencer sends each packet at most once.

Sense s of a soft read reads every level at ``offset + d(s) x D``, saturated to -128 to
+127, with d = 0, -1, +1, -2, +2, -3, +3 for s = 0 to 6 and D the soft step on
``m_rd_soft_delta``. Sense 0 is the plain hard read at the
centre entry. The block only sends the centre offsets and the soft step, and the channel sequencer
applies the steps.

TUSER is taken from the first beat of a packet and ignored on the others. While the block looks
up the first beat, TREADY is low. The packet then goes one of four ways.

========================================= ===================================================
First beat                                Outcome
========================================= ===================================================
ID outstanding, sense is the expected one accepted, written to its slot (sense 0) or the
                                          soft planes
ID outstanding, another sense index       dropped to TLAST, the read fails, READ_ERROR
ID not outstanding                        dropped to TLAST, ERROR.STRAY, STRAY_COUNT + 1
hard sense 0, no free slot                TREADY stays low until a slot frees
========================================= ===================================================

An accepted packet with TLAST before the last beat of its read's format, or without TLAST on
that beat, fails its read with READ_ERROR. A packet of the other format's length is therefore
malformed (146 beats for a 2 KiB read, 73 beats for a 4 KiB read). Beats past the last beat are
consumed and discarded up to TLAST, and a 2 KiB read writes only columns 0 to 72 of its slot
and soft planes. A slot taken by a packet stays with that packet until its TLAST, whatever
happens to the job in the meantime. Late packets of an abandoned read are dropped and counted
as stray. A length fault takes effect when the
packet's result reaches the sequencer, a few cycles after its TLAST. The next packet of the
same soft read can be looked up before that, and it is then accepted and discarded instead of
dropped as stray, so STRAY_COUNT may count one packet fewer. Which of the two happens is free.

The block tolerates a duplicated packet only while its generation has not come round again. A
duplicate is dropped as stray if its read is no longer outstanding, and it fails a soft read
that is still waiting for a later sense. A duplicate that arrives after its generation was
issued again cannot be told from a packet of the new read and is taken. A duplicate of an
abandoned read counts the ID down in place of a packet that is still due. The channel
sequencer therefore must not send duplicates.

A packet with sense index 1 to 6 fails a hard read, and a packet whose sense index is not the
next one due fails a soft read.

Read timeout
~~~~~~~~~~~~

Each outstanding read has a timer that starts at the read request's handshake, the first cycle
it counts, and counts the cycles in which the sense port is ready or idle (``s_sense_tready`` high or ``s_sense_tvalid``
low). It stops when the lookup of the read's last expected packet is accepted. When it reaches
READ_TIMEOUT (2^32 - 1 for a value of 0), the read's timer event is raised within 10 cycles. The
sequencer takes timer events one at a time and lowest tag first, ahead of every other event but
an ingest result, and the failure events of malformed packets take the same path. A read can
raise a second, inert event before its first one takes effect, so a timer event waits for at
most 2 × 63 = 126 other timer events, two per other tag, and for the ingest results taken
meanwhile. Many reads reach READ_TIMEOUT in one cycle when the sense port stalls while they
start, or when READ_TIMEOUT is lowered between them. With the completion port ready, the job
therefore ends READ_ERROR within 18 cycles plus 2 cycles for each other read that ends
READ_ERROR in the meantime, which is at most 18 + 2 × 63 = 144 cycles. An ingest result taken
in the meantime costs the timer event one cycle, or two when a packet of the result's tag is
looked up in the cycle after the result is taken, as a soft read's next sense can be, which the
18 cycles leave room for. A timed-out member read ends its job through the rebuild unit's report,
a rebuild done event, within 22 cycles of the count when no other event waits, and otherwise
also after the wait that Bounded waits gives that event. The read is abandoned when its event is taken, and its slot is freed unless a packet of
the read holds it. A packet of the read whose first beat is presented before then can still be
taken. If it is the read's last expected packet (sense 0 of a hard read, sense 6 of a soft read),
the read then ends as if the timer had not expired. An earlier sense of a soft read does not stop the timer, so the job
still ends READ_ERROR and that packet only holds its slot and set until its TLAST. Which of the
two happens is free, and either way the job ends exactly once. Back-pressure from the
block itself never counts, so a data-out port held not ready cannot time a read out. The
timeout cannot be turned off.

Decoded data out
----------------

Each released codeword is one packet of the information columns of its format (see Codeword
formats). TID and TUSER both carry the job tag on every beat. A codeword released as read
carries the raw sense-0 bits. A decoded or rebuilt codeword carries the bits that passed the
release check, and a rebuilt codeword has the format of its job.

At most three packets are open at once: two released as read (bypass) and one decoded. Beats of
the open packets interleave, and a receiver separates them by TID. Decoded packets leave in the
order in which their release checks pass, and one is ready to start once its check has passed
and every release checked before it has left the output engine. The release port takes a bypass
release while fewer than two bypass packets are open or waiting (their TLAST not yet issued),
and holds it otherwise.

The beat order is that of release 1.1, with one exception for 2 KiB bypass packets:

- A bypass packet takes the port between any two beats from the decoded packet, which resumes
  after the bypass TLAST.
- Bypass packets start in the order of their codewords' last sense beats, and one that has not
  started never takes the port from one that has.
- When a bypass TLAST is issued with another bypass packet waiting, the decoded packet that is
  open or ready to start runs to its TLAST before that packet starts (the finish rule). Without
  it, bypass releases arriving back to back could hold a decoded packet without bound.
- The exception: a 2 KiB bypass packet taken while another bypass packet is open goes first and
  takes the port from that packet, which resumes after its TLAST. The finish rule starts only
  where the packet left waiting is 4 KiB and has not started, and a 2 KiB packet waits while
  the rule is in force.

The exception applies only while data out has not been back-pressured. When data out is valid
and not ready in a cycle in which a bypass packet is open or waiting, the release 1.1 order
applies to both sizes until no bypass packet is open or waiting. A stream of 4 KiB codewords
only therefore gives the packets, contents and beat order of release 1.1, with at most two
packets open.

An error-free codeword (zero syndrome, CRC passes) of either size puts its first beat out within
24 cycles of its last input beat when the data-out port is ready, also right behind a 4 KiB or
2 KiB bypass packet, with a decoded packet open, with decoded releases waiting for the check
engine and with any events waiting at the sequencer, which takes an ingest result ahead of every
other event. This holds while the finish rule is not
in force and data out has not been back-pressured since no bypass packet was last open or
waiting. Its release must also find no other bypass packet waiting to start, and for a 4 KiB
codeword no other bypass packet open. The sense port gives this for clean codewords in sequence. A bypass
packet ends before the next codeword's last sense beat (a 2 KiB packet of 65 beats ends at least
73 beats and the ingest's gap earlier), except a 4 KiB packet followed by a 2 KiB codeword, which
the exception covers. A rebuild member released as read is added to the accumulator through the
bypass path, so it counts as an open bypass packet for these rules.

Release check order
~~~~~~~~~~~~~~~~~~~

Three kinds of request go through the release check before their data leaves: a decoded
codeword of the sequencer (a decoded release), a converged result of a BF engine (a BF release)
and a rebuilt codeword (a final release). Each request carries the format of its job, and the
check engine computes the syndrome, the CRC and the flipped bits over that format's columns. It
takes the requests from a queue of two entries and checks one at a time. A pass of the check
engine is the cycle in which it starts a codeword and one cycle per column, 147 cycles for a
4 KiB codeword and 74 for a 2 KiB one. The queue takes at most one request per cycle, in this
order:

1. a final release,
2. a BF or a decoded release. When both wait, the kind that was not taken last goes first, and
   after reset a BF release goes first.

A codeword released as read does not enter the queue. It has a queue in the sequencer and a
port at the release checker of its own, so it never waits for a check-engine pass nor behind a
decoded release.

In normal operation every verdict leaves the check engine before the next codeword reaches its
last column, so each pass lasts 147 or 74 cycles. The wait of a request is the number of cycles
in which it is offered and not taken. The bounds count passes, and the cycles given are those of
4 KiB passes, so they also bound any mix of sizes:

================ ==================== =====================================================
Request          Taken within         Ahead of it at most
================ ==================== =====================================================
final release    1 pass (146 cycles   nothing, only the queue's room
                 of waiting)
BF release       3 passes (440        one final release and one decoded release
                 cycles of waiting)
decoded release  3 passes (440        one final release and one BF release
                 cycles of waiting)
================ ==================== =====================================================

The bound on final releases ahead comes from rebuild. One rebuild runs at a time, and its final
release comes only after the previous final release has been checked, sent and reported and a
member of the new stripe has been read and released on the sequencer's port. A final release
therefore comes more than three passes after the previous one started its check, and no request
waits through two of them.

A verdict that the output engine cannot take yet (data out or a done port not ready, or packets
released as read ahead of it) holds the check engine at the last column of the next codeword.
A pass then lasts longer by the cycles of that hold, and the bounds hold in passes and in the
requests taken ahead.

Statistics
----------

The block keeps an error-weight histogram of the codewords it checks, so that firmware can
estimate the raw bit error rate without reading the completions. The error weight of a codeword
is its corrected-bit count from the release check, the value that ``m_cpl_flips`` carries for an
OK job (0 for a codeword released as read).

A codeword is counted when its release check passes and it has been used: after the handshake
of its last data beat for a codeword released as read or decoded, and after it has been added to
the accumulator for a stripe member. Stripe members count, because each is a read of its own
die and its weight is its own. A rebuilt codeword is not counted, because its weight is a sum
over other dies. A release check that fails counts nothing.

Counting runs in intervals of 2^INTERVAL_SHIFT codewords. For every counted codeword the running
interval adds one to the bin min(weight >> BIN_SHIFT, 15), adds the weight to the sum and keeps
the least and the greatest weight. When the interval holds 2^INTERVAL_SHIFT codewords, its
figures are copied to the snapshot registers in one cycle, STATS_SEQUENCE increases by one, and
the next codeword starts a new interval. Every count and the sum stop at 0xFFFFFFFF.

================ ======= ======= ==========================================================
Field            Bits    Reset   Meaning
================ ======= ======= ==========================================================
BIN_SHIFT        3:0     2       histogram bin width, 2^BIN_SHIFT corrected bits
INTERVAL_SHIFT   12:8    10      interval length, 2^INTERVAL_SHIFT codewords, 0 to 31
================ ======= ======= ==========================================================

A write to STATS_CONTROL empties the running interval, and the new settings apply from the next
codeword. An empty interval has a minimum of 0xFFFF and a maximum of 0, so the first codeword
sets both. The snapshot is kept. STATS_SEQUENCE is a sequence number, not a count, and wraps to 0.
Every snapshot register and STATS_SEQUENCE take their new values in the same cycle. A read
returns the value that its register holds in the cycle after the AR handshake, as for every other
register, so each read returns the old or the new snapshot, and once a read returns the new one
every later read does. To read a consistent snapshot, firmware reads STATS_SEQUENCE, the fields
it needs and STATS_SEQUENCE again, and reads again if the two differ. Reset clears the
snapshot registers to 0 and STATS_SEQUENCE to 0, and empties the running interval.

Codewords of both formats count in one interval, and the histogram, minimum, maximum, sum and
mean take each codeword's corrected bits once. The raw BER comes from a second sum, the BER sum,
to which a 4 KiB codeword adds its corrected bits once and a 2 KiB codeword, which has half the
bits, adds them twice. It stops at 0xFFFFFFFF like STATS_SUM, and it is not readable itself.
STATS_RAW_BER is therefore the mean over the interval's codewords of corrected bits per bit
read, exact for an interval of one size (an interval of 2 KiB codewords alone gives
floor(STATS_SUM x 2^32 / (STATS_COUNT x 73 x Z))).

Every snapshot also carries two figures derived from its sums, copied with the rest in the same
cycle. Because an interval closes at exactly 2^INTERVAL_SHIFT codewords, STATS_COUNT is that
power of two, and both figures are exact quotients rounded down:

============== ===================================================================
Register       Value
============== ===================================================================
STATS_MEAN     floor(STATS_SUM x 2^8 / STATS_COUNT), the mean error weight with 8
               fraction bits, held at 0xFFFFFFFF if it does not fit
STATS_RAW_BER  floor(BER sum x 2^32 / (STATS_COUNT x 146 x Z)), the corrected bits
               over the bits read, as a fraction with 32 fraction bits, held at
               0xFFFFFFFF if it does not fit
============== ===================================================================

Z is the build's circulant size (CAPABILITY.Z), so 146 x Z is the length of a 4 KiB codeword
in bits. A saturated sum gives its figure computed from 0xFFFFFFFF, and the BER sum of an
interval with 2 KiB codewords can saturate before STATS_SUM does. For example, an interval of
1,024 codewords of 4 KiB at Z = 256 with a sum of 38,273 gives STATS_MEAN = 9,568 (37.375) and
STATS_RAW_BER = floor(38,273 x 2^32 / 38,273,024) = 4,294,964, about 1.0e-3. The same interval
of 2 KiB codewords gives the same STATS_MEAN and twice that STATS_RAW_BER, 8,589,929.

A counted codeword is in the running interval before its job's completion is presented. A
snapshot that the codeword closes can be read from the cycle in which ``m_cpl_valid`` first
presents that job's completion, and in every later cycle until the next snapshot update.

Write-path encoder
------------------

The encoder takes the information columns of a codeword on ``s_wr`` and sends the whole
codeword on ``m_wr``, with the beats and columns of its format given under Codeword formats. The
format of a codeword is the NS_FORMAT bit of the namespace that ``s_wr_tuser`` gives with its
first beat, and ``s_wr_tuser`` is ignored on every other beat.

The information columns leave as they came in, except that with CRC_INSERT set the CRC field of
the last information column is replaced by the CRC-32C of the codeword's bits before it. The
parity columns follow, computed from the columns as sent with the format's code. CRC_INSERT and
NS_FORMAT are sampled at the first beat of each codeword (see When settings are sampled and
Codeword formats).

Both streams follow the AXI rules, and ``s_wr_tready`` never depends on ``s_wr_tvalid``. With
the input always valid and the output always ready, the output carries one beat in every cycle
with no idle cycle between codewords, and the input is ready in 130 of every 146 cycles for
4 KiB codewords and in 65 of every 73 for 2 KiB ones. The rate is 4,096 bytes of user data per
146 cycles (325 ns at 450 MHz), or 2,048 bytes per 73 cycles.

``m_wr_tuser`` carries two bits:

====================== ====== ================================================================
Field                  Bit    Value
====================== ====== ================================================================
FMT                    0      the codeword's sampled format (0 4 KiB, 1 2 KiB), on every beat
FRAMING                1      1 on the TLAST beat of a packet cut by a framing error, 0 on every
                              other beat
====================== ====== ================================================================

A codeword whose input is not framed as the format's information beats with TLAST on the last
one sets ERROR.WRITE_FRAMING, gets no parity and ends with FRAMING set. With L the last
information beat of its format (129 or 64):

================================= =============================================================
Input                             Output
================================= =============================================================
TLAST on beat k, k < L            columns 0 to k, TLAST and FRAMING on column k. The next input
                                  beat starts a new codeword.
no TLAST on beat L                columns 0 to L, TLAST and FRAMING on column L. The input beats
                                  that follow are consumed and dropped up to and including the
                                  next TLAST, and the beat after it starts a new codeword.
================================= =============================================================

With CRC_INSERT set, column L of the second case carries the CRC as usual. ERROR.WRITE_FRAMING
is set once per codeword by the offending input beat (the early TLAST, or beat L without TLAST),
with the read timing given under ERROR and the counters. The latency from an input beat
to its output beat, and the input ready pattern after a framing error, are not specified beyond
the rates above. Reset empties the encoder, and the first input beat after reset is beat 0 of a
codeword.

A packet whose TLAST beat has FRAMING clear is a whole codeword of the format that FMT gives,
146 or 73 beats long. The buffer manager's rule for these packets is given under Codeword
formats. While NS_FORMAT holds zero, ``m_wr_tdata`` and ``m_wr_tlast`` carry exactly what
release 1.1 sent.

Bounded waits
-------------

Wherever two requesters meet at a fixed-priority choice, the one that loses waits, and every
such wait has a bound. The table gives each bound in the unit in which the requester is served
(decodes, events, reports, packets or cycles) and the condition under which it holds. A wait in
cycles counts the cycles in which the request is presented and not taken. Normal operation comes
first, then the cases of rebuild, soft reads and errors.

====================== ========================== ============================================== ===============================
Choice                 Who waits                  Bound                                          Condition
====================== ========================== ============================================== ===============================
decodes to cores       a core decode request, a   passed by at most one later request, a rebuild none
                       fallback included          member taking core NUM_CORES - 1, so at most 8
                                                  decodes go to cores ahead of it
reserved core          a rebuild member decode    waits for the requests that a member passed,   none
                                                  so at most 7 decodes, all of earlier requests,
                                                  go to core NUM_CORES - 1 ahead of it
decodes to BF engines  an eligible decode         passed by none, so at most 7 decodes go to     none
                                                  engines ahead of it
BF release requests    a converged BF result      passed by none, the oldest converged result    none
                                                  is requested first
check queue            a BF or a decoded release  3 check-engine passes (440 cycles), with at    every verdict taken by the
                       of the release checker     most one final release and one request of the  output engine before the next
                                                  other kind taken ahead (see Release check      codeword's last column
                                                  order)
check queue            a final release            1 check-engine pass (146 cycles)               as above
core results           a core with a finished     at most NUM_CORES - 1 other results, taken in  none
                       decode                     turn
sequencer events       an ingest result           1 cycle, while the event ahead of it is held   none
                                                  for a lookup of its tag
sequencer events       any event but a timer      512 cycles                                     completion port ready in every
                       event                                                                     cycle of the wait
codeword buffer reads  a core, an engine's load,  none waits, because a slot belongs to one      none
                       the check engine, the      step at a time and each slot bank has one
                       output engine              user per cycle
data-out, bypass       a taken bypass packet      none for a 2 KiB packet, nor for a 4 KiB one   data-out ready in every cycle,
                                                  with no other bypass packet open: its first    no finish rule in force
                                                  column is issued in the next cycle. Otherwise
                                                  the rest of the open bypass packet
release as read        a codeword released as     no decoded release and no check-engine pass.   none
                       read, from its ingest      It has its own queue and release port and is
                       result to the release      presented at that port 4 cycles after its
                       port                       ingest result is taken
data-out, bypass       a bypass release at the    the TLAST of one of the two open bypass        none
                       release port               packets
data-out, bypass       a taken bypass packet      the rest of the decoded packet and of the      data-out ready in every cycle
                       under the finish rule      older bypass packet, at most 130 beats and
                                                  146 columns
data-out, decoded      a decoded packet ready to  starts once no bypass packet is open, or at    as for an open decoded packet
                       start                      the first bypass TLAST that starts the finish
                                                  rule. At most 28 bypass packets (19 with one
                                                  size) end before it starts
data-out, decoded      an open decoded packet     at most 28 bypass packets come between its     data-out ready in every cycle,
                                                  first beat and its TLAST, 19 when every        and each bypass release taken
                                                  packet has one size                            at least L + 7 cycles after the
                                                                                                 one before, L the beats of the
                                                                                                 later packet
soft wait queues       the job at the head of the passed by at most one member grant made in a   none
                       job queue                  cycle in which a plane set and one of slots 0
                                                  to 6 are free for it
rebuild done queue     a finished rebuild's       enters the queue in the first cycle with room  none
                       report                     and leaves behind at most 4 earlier reports,
                                                  none of them a refusal taken in or after
                                                  the cycle in which the rebuild ended
rebuild done queue     a rebuild request          waits for at most one finished report to       none
                                                  enter the done queue
slot for a first beat  a hard packet's first beat passed by at most 2 grants, one per soft       the first beat stays presented
                                                  plane set
retry table reads      a RETRY_ENTRY or           1 cycle, or 3 cycles when a word-1 write       none
                       RETRY_EXT register read    stores an entry during the wait
timer events           a timeout or a malformed   at most 126 other timer events, two per other  completion port ready
                       packet                     tag, lowest tag first, and the ingest results
                                                  taken meanwhile, and 144 cycles from the count
                                                  to the completion (see Read timeout). A member
                                                  read's timeout ends its job through a rebuild
                                                  done event, within 22 cycles of the count when
                                                  no other event waits, and otherwise also after
                                                  that event's wait (sequencer events)
====================== ========================== ============================================== ===============================

The sequencer takes one event per cycle, in the order ingest result, timer, release done, decode
done, rebuild done, member start, grant and new job. An ingest result is therefore taken in the
cycle it is presented unless the event in E1 is held for one cycle by a lookup of its tag, and
the ingest's lookups are several cycles apart. The job tracker's completion queue has room for a
record of every tag, so the sequencer's own completion queue holds two records at most and never
stops it, whatever the completion port does. The 512-cycle bound holds because the sources above
the new-job event present few events: a release done at most once per 65 data-out beats or
check-engine pass (74 cycles), a decode done at most once per core or BF decode, an ingest
result or a member start at most once per 73 sense beats, and a timer event or a rebuild report
at most once per job, while a waiting new job keeps further jobs out. These are the rates of
2 KiB codewords, and 4 KiB ones give half of them. Even with every source at its 2 KiB rate, the
events above a waiting new job take about a tenth of the cycles, so the 126 timer events and the
few events pending at the start are taken well within the 512 cycles.

Members are served first, except after a pass. A member grant passes the job at the head when
it is made in a cycle in which a plane set and one of slots 0 to 6 are free. After a pass the
next grant goes to that job, and no member is granted until it has been, even while it waits for
a set or a job slot. A member grant made while the head has no room for it is not a pass and
does not hold the members back. A member can meet a head that has room in two ways: a member
that waited for a set takes the first one that frees, and a member joins its queue by an
ingest, decode or release result, which the sequencer takes ahead of a grant, so it can join
while the head's grant event is presented. In both cases the second member of the stripe finds the head passed
and waits for it.

The ingest delivers a codeword released as read no sooner than its sense packet of 146 or 73
beats after the previous one, and its bypass packet has 130 or 65 beats. Releases as read reach
the release unit from a queue of their own, 4 cycles after the sequencer takes their ingest
results, and one result can wait a cycle for a lookup. With data out ready they therefore arrive
at least 145 or 72 cycles apart, which is L + 7 cycles or more, L being the beats of the later
packet (137 cycles before a 4 KiB packet, 72 before a 2 KiB one). Two releases arrive closer only
when the release port has held the first while two bypass packets were open or waiting, which
back-pressure on data out brings. The bound on bypass packets inside an open decoded packet is
therefore stated for releases taken at least L + 7 cycles apart, and closer releases let more
bypass packets in. Between the releases of the first and the last of n
bypass packets that start inside a decoded packet of D beats, at least 7(n - 1) + L_n - L_1
cycles are free of bypass beats, and the decoded packet issues a beat in each of them. So
7(n - 1) + L_n - L_1 < D, which gives n at most 19 for packets of one size, as in release 1.1,
and at most 28 for a 4 KiB decoded packet met first by a 4 KiB bypass packet and last by a 2 KiB
one. A stripe member's bypass of 146 or 73 beats counts with its own length. A decoded packet
ready to start waits for the same bypass packets, because it starts in the first cycle in which
no bypass packet is open. The finish rule holds a taken bypass packet for the rest of the
decoded packet and of the older bypass packet, at most 130 beats each. A waiting grant for the last free slot goes ahead of a hard
packet's first beat, but a plane set frees only when its soft read ends, and those senses queue
behind the waiting packet, so each set lets at most one grant through. The sequencer reads the
retry table at most every other cycle, and the register port stores at most one entry in three
cycles, because a write waits for the B handshake of the one before. A register read of the
table therefore waits at most one cycle for sequencer reads alone, and at most three (a
sequencer read, a store and a sequencer read) when a store comes during the wait.

Core NUM_CORES - 1 takes the oldest waiting rebuild member first, unless a core request that a
member already passed waits. That request goes first, so no core request is passed twice. A
member then waits only for requests that arrived before it.

A finished rebuild's report has the done queue ahead of refusals. From the cycle in which the
last member or the final release ends a rebuild until its report is queued, the rebuild unit
takes no rebuild request, so no refusal can take the room that the report waits for.

Where requests meet
-------------------

+------------------------------------+----------------------------------------------------------------+
| Case                               | Outcome                                                        |
+====================================+================================================================+
| descriptor with an active tag      | consumed, DUP_TAG set, no completion, active job unchanged     |
+------------------------------------+----------------------------------------------------------------+
| descriptor in the cycle of the     | tag still active, so a duplicate                               |
| tag's completion handshake         |                                                                |
+------------------------------------+----------------------------------------------------------------+
| STICKY[d] or STICKY_QLC[d] written | see Sticky table and ID_RETIRE                                 |
| by firmware around a hardware      |                                                                |
| write                              |                                                                |
+------------------------------------+----------------------------------------------------------------+
| two hardware writes of one sticky  | see Sticky table and ID_RETIRE                                 |
| entry                              |                                                                |
+------------------------------------+----------------------------------------------------------------+
| a job or member starting around a  | see Sticky table and ID_RETIRE                                 |
| hardware write of its sticky entry |                                                                |
+------------------------------------+----------------------------------------------------------------+
| CLASS_MODE written while a job of  | the job keeps its mode (see Cell modes)                        |
| its class is active                |                                                                |
+------------------------------------+----------------------------------------------------------------+
| NS_FORMAT written around a         | see Codeword formats                                           |
| descriptor or write-path first     |                                                                |
| beat, or while jobs or codewords   |                                                                |
| of its namespace are in flight     |                                                                |
+------------------------------------+----------------------------------------------------------------+
| register read and write in one     | the read returns the value before the write, except a read of  |
| cycle, same address                | the retry table (see Retry table)                              |
+------------------------------------+----------------------------------------------------------------+
| STATUS read and a descriptor or    | see STATUS                                                     |
| completion handshake               |                                                                |
+------------------------------------+----------------------------------------------------------------+
| ERROR bit set and cleared in one   | stays set                                                      |
| cycle                              |                                                                |
+------------------------------------+----------------------------------------------------------------+
| STRAY_COUNT cleared and counted in | reads 1                                                        |
| one cycle                          |                                                                |
+------------------------------------+----------------------------------------------------------------+
| setting written around the cycle   | the sampling point of the setting decides (see When settings   |
| in which it is sampled             | are sampled)                                                   |
+------------------------------------+----------------------------------------------------------------+
| word-1 write of a retry entry and  | the request carries the whole new entry if the write's later   |
| a read request that takes that     | handshake came before R-2, else the whole old one, all fifteen |
| entry                              | levels and the retry class together                            |
+------------------------------------+----------------------------------------------------------------+
| BF_DECODES or BF_FALLBACKS cleared | reads the events counted in that cycle, at most 1 decode       |
| and counted in one cycle           | (taken by an engine in the cycle before) or 3 fallbacks        |
+------------------------------------+----------------------------------------------------------------+
| ID_RETIRE and a read issue for the | the issue sees the generations before the retire               |
| tag in one cycle                   |                                                                |
+------------------------------------+----------------------------------------------------------------+
| ID_RETIRE and a new abandonment of | the abandoned read keeps its count of packets due              |
| a read of the tag in one cycle     |                                                                |
+------------------------------------+----------------------------------------------------------------+
| retry-table register read while    | the register read waits (see Bounded waits) and returns the    |
| the sequencer reads the table or a | entry given under Retry table                                  |
| word-1 write stores an entry       |                                                                |
+------------------------------------+----------------------------------------------------------------+
| statistics read and a snapshot     | the read returns the value held in the cycle after its AR      |
| update                             | handshake, so the old or the new snapshot, never a mix         |
+------------------------------------+----------------------------------------------------------------+
| STATS_CONTROL write and a counted  | the codeword is counted in the interval that the write starts, |
| codeword in one cycle              | so it closes no snapshot of the emptied interval               |
+------------------------------------+----------------------------------------------------------------+
| the last free slot wanted by a     | the soft read takes it, and the packet waits for the next slot |
| soft-read reservation (at issue or |                                                                |
| by a grant) and a first beat       |                                                                |
+------------------------------------+----------------------------------------------------------------+
| soft-read grant wanted by a        | the member, unless a member grant has passed the job at the    |
| waiting member and the job at the  | head, which then goes first (see Bounded waits)                |
| head of the job queue              |                                                                |
+------------------------------------+----------------------------------------------------------------+
| bypass and decoded packets ready   | the order of release 1.1, with one exception for a 2 KiB       |
| or open                            | bypass packet while data out is not back-pressured (see        |
|                                    | Decoded data out)                                              |
+------------------------------------+----------------------------------------------------------------+
| completions of different jobs      | order free                                                     |
+------------------------------------+----------------------------------------------------------------+
| decodes to cores                   | arrival order, core choice free, except that core NUM_CORES -  |
|                                    | 1 takes a rebuild member first unless a request that a member  |
|                                    | passed waits, and a fallback goes ahead of every request that  |
|                                    | arrived after it                                               |
+------------------------------------+----------------------------------------------------------------+
| eligible decodes to BF engines     | arrival order, engine choice free                              |
+------------------------------------+----------------------------------------------------------------+
| BF and decoded release requests at | a final release first, then of BF and decoded releases the     |
| the check queue                    | kind not taken last (BF after reset), so each waits for at     |
|                                    | most one of the other kind and is taken within 3 check-engine  |
|                                    | passes                                                         |
+------------------------------------+----------------------------------------------------------------+


Error cases
-----------

========================================================== ==========================================
Case                                                       Outcome
========================================================== ==========================================
read timeout                                               READ_ERROR, no further read, ID abandoned
packet short or long for the read's format                 READ_ERROR, ID abandoned if senses are due
packet with the wrong sense index                          dropped, READ_ERROR, ID abandoned
packet matching no outstanding read                        dropped, STRAY, STRAY_COUNT + 1
late packet of an abandoned read                           dropped, STRAY, counts the ID down
no usable read ID                                          READ_ERROR, NO_READ_ID, no request sent
erased page                                                ERASED, nothing released
zero syndrome, CRC fails                                   step failed, next step
hard weight above SYN_CEILING                              step failed without decode
hard weight exactly SYN_CEILING                            decoded
decode not converged                                       step failed
converged, release check fails                             step failed, nothing sent
BF decode stopped at BF_MAX_ITER                           decoded by a core, no read
BF result, release check fails                             decoded by a core, nothing sent, no read
rebuild with die outside STRIPE_MASK or no other die in it UNCORRECTABLE
rebuild member ERASED or UNCORRECTABLE                     UNCORRECTABLE
rebuild member READ_ERROR                                  READ_ERROR
duplicate descriptor                                       DUP_TAG, no completion
========================================================== ==========================================

Reset
-----

Reset is synchronous and covers the whole block, which is one clock domain. The block samples
``rst_n`` into one register, so it is in reset in each cycle that follows a cycle in which
``rst_n`` is low (sampled at the rising edge). From the second cycle of ``rst_n`` low, up to and
including the first cycle with ``rst_n`` high again, every valid and ready output is low, so no
port accepts or offers a transfer, and ``irq`` is low. The first cycle of ``rst_n`` low is still
a normal cycle, and a transfer in it completes. A neighbor that is reset by the same ``rst_n``
may drop its valid in that cycle without a handshake, and the block takes this as the end of
the transfer. A reset of one cycle of ``rst_n`` low is a whole reset. Before the first clock
edge after power-up the reset register holds no value, so the outputs are unknown in that first
cycle.

Reset clears every job without a completion, every read ID and generation, the slots, the
soft-plane sets, the wait queues, the decode queue, the cores, the BF engines with their result
buffers, the release checker, the rebuild unit (its job, its request queue and the accumulator),
the statistics and the encoder. A reset while BF engines decode or hold results therefore ends
those decodes with no fallback and no release. An open data-out packet is cut without its
TLAST. Every register and table returns to the reset value given under Registers, and the retry
table reads as given under Retry table, so no register write made before the reset survives it.

The register port ends every access that has not completed by the end of the first cycle of
``rst_n`` low:

* A write whose later handshake comes before that cycle takes effect in a normal cycle, and the
  reset then clears what it wrote. A write whose later handshake comes in that cycle would take
  effect in a reset cycle, so it changes nothing.
* An AW or W taken without its other half is dropped. After reset the port waits for both
  halves of a new write, and a lone half sent after reset pairs with the other half sent after
  it.
* A BVALID or RVALID that has not been handshaken by the end of that cycle is dropped, and a
  read that has not raised RVALID by then, a read waiting for the retry table included, is
  dropped too. None of them is answered after reset.

The second cycle with ``rst_n`` high is the first normal cycle. A register access in that cycle
is served and sees the reset values. The descriptor port stays not ready because ENABLE resets
to 0. A sense packet in that cycle is looked up as usual and, with no read outstanding, dropped
as stray.

Integration rules:

* The channel sequencer is reset with the block and restarts at a packet boundary. Generations
  restart after reset, so a packet of a read issued before the reset could otherwise match a
  new read.
* The buffer manager is reset with the block, so both streams restart at a packet boundary. A
  write-path packet cut by reset would otherwise be taken as a new one, shifted, and given a
  valid CRC. The encoder sets ERROR.WRITE_FRAMING when an input TLAST is not on the last
  information beat of the codeword's format.
* The register master is reset with the block, so it starts every access again with AW, W and
  AR after reset. A master that is not reset and sends only the missing half of a write cut by
  reset leaves the port waiting for the other half.
* Firmware treats every job active at reset as lost, and it reprograms CLASS_MODE, the retry
  table, the LLR tables and both sticky tables before setting ENABLE.
