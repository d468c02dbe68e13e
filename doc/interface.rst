Takin-ECC interface specification
=================================

Takin-ECC reads TLC NAND pages through a channel controller, corrects every
18,560-bit codeword with a quasi-cyclic LDPC code and writes the corrected
sectors to memory. Firmware posts 32-byte descriptors to a job ring in memory
and reads 16-byte completion records back from a completion ring. Every
codeword selected by a read job gets exactly one completion, and completions
appear in the ring in job order and, within a job, in codeword order. Write
jobs encode eight sectors from the host write stream and program them through
the channel controller.

This document specifies what you see at the ports and in the registers. It is
complete enough to write a reference model and tests from. Where two requests
can meet on one address or resource, the outcome is given, or the document
says that the order is free.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``TKN_SOFT``
     - 1
     - 0 removes the soft decoder (soft-information builder, layered
       scheduler, check-node lanes and their RAM). Policy ``auto`` then ends
       after valley search, and soft policies complete as uncorrectable with
       the unsupported flag.
   * - ``TKN_RLT``
     - 1
     - 0 removes the read-level tracking cache. The recovery ladder skips the
       tracking read, and ``RLT_FLUSH`` and aging writes are accepted and do
       nothing.
   * - ``TKN_ADDR_W``
     - 40
     - AXI address width.

The ports are the same in every build. The block supports 8 dies, 32 jobs in
flight, 32 read tags and 8 pages in recovery.

Clock and reset
---------------

The block has one clock, ``clk``, specified at 80 MHz, and one active-low
asynchronous reset, ``rst_n``. Reset is released synchronously inside the
block. There is no second clock domain.

While ``rst_n`` is low, and until the internal release, every ready output and
every valid output is low and ``PREADY`` is low, so no port accepts or
offers a transfer. The block comes out of reset idle, with both rings empty,
all ring registers zero and every table cleared, except the retry, LLR,
threshold and page-level tables, which take the reset values given in the
register map. Statistics counters reset to zero.

A reset abandons AXI bursts, stream packets and channel requests in flight.
You must therefore reset the AXI slave, the channel controller (request,
response, read stream and write stream) and the host write stream source
together with the block. A component that is not reset with the block sees
undefined behaviour.

The internal reset is released on the second rising edge of ``clk`` after
``rst_n`` rises, so no transfer completes on the first two edges. An APB
access can complete from the fourth edge on, because ``pready`` comes from
a register that is loaded one cycle after the release at the earliest. The other ports follow their own
flow control from the release on (the host write stream, for example, is
ready only while a write job needs data). A transfer offered in the first
cycle after reset waits for its ready, and it is neither lost nor taken
twice.

To stop without reset, set ``CTRL.DRAIN``. The block then fetches no new
descriptor, finishes every job and transfer it has started, and sets
``STATUS.IDLE`` and the ``DRAINED`` interrupt.

Ports
-----

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Active-low asynchronous reset
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

.. list-table:: APB4 slave (registers)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``paddr``
     - in
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - Write data
   * - ``pstrb``
     - in
     - 4
     - Write strobes; a write with any strobe low is taken as a full-word
       write of the bytes whose strobes are high, the others unchanged
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - Read data, from a register, in the cycle in which ``pready`` is high;
       0 in every other cycle
   * - ``pready``
     - out
     - 1
     - From a register; high for one cycle to end an access, after the wait
       states that the register map gives for its address; low in reset
   * - ``pslverr``
     - out
     - 1
     - High with ``pready`` for an access to an address that is not in the
       register map

.. list-table:: AXI4 master (64-bit data)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 4
     - Transaction IDs; the values are not specified
   * - ``m_axi_bid``, ``m_axi_rid``
     - in
     - 4
     - Response IDs
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - ``TKN_ADDR_W``
     - Byte address, always 8-byte aligned
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - Burst length minus one, at most 15
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - Always 3 (8 bytes)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - Always 4'b0011
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - Always 0
   * - ``m_axi_awlock``, ``m_axi_arlock``, ``m_axi_awqos``, ``m_axi_arqos``
     - out
     - 1, 1, 4, 4
     - Always 0
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_wdata``
     - out
     - 64
     - Write data, little-endian
   * - ``m_axi_wstrb``
     - out
     - 8
     - Always 8'hFF
   * - ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, out, in
     - 1
     - Write data handshake
   * - ``m_axi_bresp``, ``m_axi_bvalid``, ``m_axi_bready``
     - in, in, out
     - 2, 1, 1
     - Write response; SLVERR and DECERR are errors
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 64, 2, 1
     - Read data; SLVERR and DECERR are errors
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake

.. list-table:: Channel read stream (AXI4-Stream slave, from the channel controller)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_rd_tvalid``, ``s_rd_tready``
     - in, out
     - 1
     - Handshake; backpressure only through ``s_rd_tready``
   * - ``s_rd_tdata``
     - in
     - 16
     - Raw (scrambled) codeword bits
   * - ``s_rd_tlast``
     - in
     - 1
     - Last beat of a codeword
   * - ``s_rd_tid``
     - in
     - 5
     - Read tag of the request
   * - ``s_rd_tuser``
     - in
     - 3
     - Codeword index within the page (0 to 7)

.. list-table:: Channel request port (master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_req_valid``, ``m_req_ready``
     - out, in
     - 1
     - Handshake
   * - ``m_req_tag``
     - out
     - 5
     - Request tag
   * - ``m_req_op``
     - out
     - 2
     - 0 read, 1 program
   * - ``m_req_die``
     - out
     - 3
     - Die
   * - ``m_req_row``
     - out
     - 24
     - Row (page) address
   * - ``m_req_ptype``
     - out
     - 2
     - Page type: 0 lower, 1 middle, 2 upper, 3 SLC
   * - ``m_req_offsets``
     - out
     - 56
     - Seven signed 8-bit read-level offsets, level 1 in bits 7:0 to level 7
       in bits 55:48; zero for program
   * - ``m_req_sense``
     - out
     - 2
     - 0 hard read, 1 soft read, 2 program
   * - ``m_req_mask``
     - out
     - 8
     - Codewords to return (read) or 8'hFF (program)

.. list-table:: Channel response port (slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_rsp_valid``, ``s_rsp_ready``
     - in, out
     - 1
     - Handshake
   * - ``s_rsp_tag``
     - in
     - 5
     - Tag of the request
   * - ``s_rsp_fail``
     - in
     - 1
     - 1 for FAIL (read or program failed), 0 for OK

.. list-table:: Host write stream (AXI4-Stream slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_host_tvalid``, ``s_host_tready``
     - in, out
     - 1
     - Handshake
   * - ``s_host_tdata``
     - in
     - 64
     - Sector bytes, little-endian
   * - ``s_host_tlast``
     - in
     - 1
     - Last beat of a sector (beat 259)

.. list-table:: Channel write stream (AXI4-Stream master, to the channel controller)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_wr_tvalid``, ``m_wr_tready``
     - out, in
     - 1
     - Handshake
   * - ``m_wr_tdata``
     - out
     - 16
     - Scrambled codeword bits
   * - ``m_wr_tlast``
     - out
     - 1
     - Last beat of a codeword (beat 1,159)
   * - ``m_wr_tid``
     - out
     - 5
     - Tag of the program request

The code
--------

The code has a base matrix of 15 rows and 145 columns of 128 x 128 circulant
permutation matrices. The generated include ``rtl/include/tkn_code.vh``
holds the shifts and is the only definition of the code; the reference model
reads the same file. A circulant with shift ``s`` in row block ``i`` and
column block ``j`` connects check ``128*i + r`` to codeword bit
``128*j + ((r + s) mod 128)``.

Columns 0 to 129 are information columns of weight 4. Column 130 has weight
3 with shifts ``a``, 0 and ``a`` in rows 0, 7 and 14. Column ``130 + t``
(``t`` from 1 to 14) has shift 0 in rows ``t - 1`` and ``t``. The code has
551 circulants, a row degree of at most 37 and no 4-cycles.

Codeword layout
~~~~~~~~~~~~~~~

A codeword holds 18,560 bits in 145 column blocks of 128 bits. Bit
``n = 128*j + k`` is bit ``k`` of column block ``j``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - 0 to 16,383
     - Sector data, bytes 0 to 2,047
   * - 16,384 to 16,639
     - Metadata, bytes 0 to 31 (sector bytes 2,048 to 2,079)
   * - 16,640 to 18,559
     - Parity, 1,920 bits

Sector byte ``b`` occupies bits ``8*b`` to ``8*b + 7``, least significant
bit first, so column block ``j`` of the information part is sector bytes
``16*j`` to ``16*j + 15``. Metadata bytes 28 to 31 hold the CRC-32 of
sector bytes 0 to 2,075, least significant byte first. The CRC is zlib's
``crc32`` (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF).

Scrambling and the 16-bit stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every codeword is scrambled on the flash. Stream word ``w`` (0 to 1,159)
carries codeword bits ``16*w`` to ``16*w + 15``, with bit ``16*w + t`` in
``tdata[t]``, XORed with keystream bit ``16*w + t``. The same holds for the
channel write stream.

The keystream comes from a 31-bit Fibonacci LFSR with the polynomial
x^31 + x^28 + 1. Its state ``s[30:0]`` is loaded for each codeword with
``s[30:28]`` = codeword index, ``s[27:4]`` = row address and
``s[3:0]`` = 4'b1011. Keystream bit 0 is ``s[30]`` of the loaded state. Each
step outputs ``s[30]`` and then shifts ``s <= {s[29:0], s[30] ^ s[27]}``, so
keystream bit ``n`` is the output of step ``n``. Reads, soft reads and
programs of the same codeword use the same keystream.

Encoding
~~~~~~~~

Let ``lambda_i`` be the XOR over the information columns of row ``i`` of
each column block rotated by its shift. The parity blocks are
``p0 = lambda_0 ^ ... ^ lambda_14``, ``p1 = lambda_0 ^ P^a(p0)``,
``p(t+1) = lambda_t ^ p(t)`` for ``t`` from 1 to 13, except
``p8 = lambda_7 ^ p7 ^ p0``. Parity block ``t`` is column block ``130 + t``.

Descriptors
-----------

A descriptor is 32 bytes, four little-endian 64-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 7:0
     - ``OPCODE``
     - 1 read, 2 write; anything else is invalid
   * - 0
     - 10:8
     - ``DIE``
     - Die
   * - 0
     - 15:11
     - reserved
     - Ignored
   * - 0
     - 39:16
     - ``ROW``
     - Row address
   * - 0
     - 41:40
     - ``PTYPE``
     - Page type: 0 lower, 1 middle, 2 upper, 3 SLC
   * - 0
     - 47:42
     - reserved
     - Ignored
   * - 0
     - 55:48
     - ``CW_MASK``
     - Codewords of the page; bit ``k`` selects codeword ``k``
   * - 0
     - 59:56
     - ``POLICY``
     - 0 ``auto``, 1 ``hard``, 2 ``soft1``, 3 ``soft2``, 4 ``soft3``;
       other values are invalid
   * - 0
     - 62:60
     - ``LUT``
     - LLR table for soft decoding
   * - 0
     - 63
     - reserved
     - Ignored
   * - 1
     - 15:0
     - ``JOB_TAG``
     - Returned in every completion of the job
   * - 1
     - 63:16
     - reserved
     - Ignored
   * - 2
     - 63:0
     - ``DATA_ADDR``
     - Sector buffer; codeword ``k`` is written to ``DATA_ADDR + 2048*k``
   * - 3
     - 63:0
     - ``META_ADDR``
     - Metadata buffer; codeword ``k`` is written to ``META_ADDR + 32*k``

A descriptor is invalid when the opcode or policy is not defined, the mask is
empty, a write has a mask other than 8'hFF, or a read's ``DATA_ADDR`` or
``META_ADDR`` is not 8-byte aligned or has bits set at or above
``TKN_ADDR_W``. An invalid descriptor reads no page. It gets one completion
per selected codeword, or a single completion for codeword 0 when the mask is
empty, each with status uncorrectable and the invalid flag.

Write descriptors ignore words 2 and 3 and the policy and LUT fields. The
sectors come from the host write stream.

Completion records
------------------

A completion record is 16 bytes, two little-endian 64-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 15:0
     - ``JOB_TAG``
     - From the descriptor
   * - 0
     - 18:16
     - ``CW``
     - Codeword index
   * - 0
     - 19
     - reserved
     - 0
   * - 0
     - 23:20
     - ``STATUS``
     - See the status table
   * - 0
     - 28:24
     - ``FLAGS``
     - Bit 24 read failure, 25 bus error, 26 invalid, 27 unsupported,
       28 statistics missing
   * - 0
     - 30:29
     - ``DECODER``
     - Decoder of the winning or erased read: 0 none when it needed no
       decode, 1 bit-flipping, 2 layered min-sum
   * - 0
     - 31
     - reserved
     - 0
   * - 0
     - 46:32
     - ``CORR_BITS``
     - Corrected bits of the winning decode
   * - 0
     - 47
     - reserved
     - 0
   * - 0
     - 52:48
     - ``ITERS``
     - Iterations of that decode, 0 when ``DECODER`` is 0
   * - 0
     - 55:53
     - reserved
     - 0
   * - 0
     - 60:56
     - ``READS``
     - Reads of the codeword, all kinds
   * - 0
     - 63:61
     - reserved
     - 0
   * - 1
     - 7:0
     - ``LEVEL_CODE``
     - Offset code of the winning read (for ``ERASED``, of the read found
       erased), 8'hFF when none won
   * - 1
     - 63:8
     - ``LEVEL_OFFSETS``
     - The seven offsets of that read, level 1 in bits 15:8; levels
       the page type does not use, and all levels when none won, are 0

.. list-table:: Status values
   :header-rows: 1

   * - Value
     - Name
     - Meaning
     - Data written
   * - 0
     - ``CLEAN``
     - Zero syndrome and matching CRC on a first-step read, no decoding
     - yes
   * - 1
     - ``CORRECTED``
     - Bit-flipping decode of a first-step read reached a zero syndrome and a
       matching CRC
     - yes
   * - 2
     - ``RECOVERED``
     - Success on a read of the recovery ladder (tracking, retry, valley or
       soft)
     - yes
   * - 3
     - ``ERASED``
     - The raw read was within the erase threshold of all ones
     - no
   * - 4
     - ``UNCORRECTABLE``
     - No read decoded to a zero syndrome within the caps, or the job could
       not run (invalid, unsupported, read failure)
     - no
   * - 5
     - ``CRC_MISMATCH``
     - A read decoded to a zero syndrome but its CRC did not match, and no
       later read succeeded
     - no

The first-step reads of a codeword are its first read and at most one repeat
of it (after a FAIL or a stream error). ``READS`` counts every request whose
mask included the codeword, failed ones too. ``CORR_BITS`` is the number of
the 18,560 bits where the decoded word differs from the hard decision of the
winning read (0 for ``CLEAN``). For ``UNCORRECTABLE`` and ``CRC_MISMATCH``
records, ``CORR_BITS`` is 0, and ``DECODER`` and ``ITERS`` are those of the
codeword's soft decode or, without one, of its last read that was delivered
intact (0 when that read had a zero syndrome or no read was delivered).
For a write job, each codeword's status is ``CLEAN`` on a program OK
and ``UNCORRECTABLE`` with the read-failure flag on a program FAIL, with
``READS`` 1 and ``LEVEL_CODE`` 8'hFF.

The read-failure flag is set only on ``UNCORRECTABLE`` and
``CRC_MISMATCH`` records, of codewords for which any read got a FAIL
response or was not delivered intact. A successful record never carries it.

The bus-error flag is set when a data or metadata write, or the re-read of
the descriptor's buffer addresses, got an error response. Then ``STATUS``
keeps the decode outcome, but the data in memory is not valid.

Rings
-----

Both rings are arrays in memory of ``2^SIZE`` entries (``SIZE`` from 1 to
12) at an aligned base address. Indices run from 0 to ``2^SIZE - 1`` and
wrap. A ring of ``N`` entries holds at most ``N - 1`` valid entries.

.. list-table::
   :header-rows: 1

   * - Ring
     - Producer index (written by)
     - Consumer index (written by)
     - Entry address
   * - Job ring
     - ``JQ_TAIL`` (firmware)
     - ``JQ_HEAD`` (block)
     - ``JQ_BASE + 32*index``
   * - Completion ring
     - ``CQ_TAIL`` (block)
     - ``CQ_HEAD`` (firmware)
     - ``CQ_BASE + 16*index``

You post jobs by writing descriptors at ``JQ_TAIL`` onwards and then writing
the new ``JQ_TAIL``. While ``CTRL.ENABLE`` is set and ``CTRL.DRAIN`` and
``STATUS.JQ_HALTED`` are clear, the block fetches the descriptor at its fetch
index (``JQ_FETCH``) whenever the fetch index differs from ``JQ_TAIL`` and a
job-table entry is free. It reads each descriptor once for admission, and
again only after the job ring has halted at it (see Errors). A fetched
descriptor is admitted when the completion ring has room for all its
records: the number of free completion entries,
``N - 1 - ((CQ_RESV - CQ_HEAD) mod N)``, must be at least the number of
records the descriptor produces. ``CQ_RESV`` is the index after the last
reserved entry. Admission reserves that many consecutive entries in codeword
order and advances ``CQ_RESV``. Until then the block holds the descriptor,
keeps ``STATUS.IDLE`` clear and fetches nothing else, so jobs are admitted
in ring order.

The record count is checked against ``N - 1`` before the wait for room. A
descriptor that produces more records than that could never be admitted, so
it is not held. The job ring halts at it as on a fetch error
(``STATUS.JQ_HALTED``, ``JQ_ERR``), the descriptor gets no completion and
``JQ_FETCH`` stays at it. Nothing of it is kept in the block, and
``STATUS.IDLE`` is set as soon as the jobs before it have finished and no
transfer is open. To run it, clear ``CTRL.ENABLE``, enlarge the completion
ring (``CQ_SIZE``, and ``CQ_BASE`` if needed), set ``CTRL.ENABLE`` and write
``CTRL.JQ_RESUME``, which fetches the descriptor again. A write job, for
example, produces eight records and needs ``CQ_SIZE`` 4 or more.

A descriptor entry belongs to the block from the fetch until every record of
its job is published, because the output unit reads ``DATA_ADDR`` and
``META_ADDR`` again from the ring entry before it writes a codeword. The
block then advances ``JQ_HEAD`` past it. ``JQ_HEAD`` advances in ring order,
and you may overwrite entries from ``JQ_HEAD`` up to ``JQ_TAIL`` only.

Records are written to their reserved entries in any order, each as one
two-beat burst. ``CQ_TAIL`` advances over the contiguous run of reserved
entries whose record write has received an OKAY response, so records become
visible strictly in job order and codeword order. Each advance sets the
``CQ_POST`` interrupt. You consume records from ``CQ_HEAD`` up to
``CQ_TAIL`` and then write ``CQ_HEAD``. A record write is issued only after
every data and metadata write of its codeword has received its response.

Writes to ``JQ_TAIL`` and ``CQ_HEAD`` are taken modulo ``N``. If you make
``JQ_TAIL`` pass ``JQ_HEAD`` or ``CQ_HEAD`` pass ``CQ_TAIL``, the behaviour
is undefined.

Read jobs
---------

First reads
~~~~~~~~~~~

For each admitted read job with policy ``auto`` or ``hard``, the block sends
one hard read request (sense 0) with all selected codewords in the mask, at
the default levels (offset code 17, all offsets 0). First reads and program
requests are sent in job order. Requests of recovery take priority over them
at the request port.

The first step of an ``auto`` page (its first read and the repeat, see
repeats and caps) runs without a recovery context, like that of a ``hard``
page. A codeword that succeeds in it completes at its outcome. From its
first read the page holds one of 24 first-step entries, which keeps the
first-step results of each failing codeword: the best read (code 17, the
syndrome weight and raw ones count), the iteration count, whether it decoded
and whether its CRC failed, its read count and whether a read failed. The
entry is freed once every codeword of the page has completed, or when the
page takes its context (see recovery).

There is one entry for every job in flight beyond the 8 recovery contexts
(32 - 8). A job holds an entry or a context, not both, but a context can
stay in use after the last record of its page has been written. It is free
again once the response to the page's last read has been accepted (see read
failures during recovery) and the sequencer has had at most three more
turns for the context, each within the service bound. That is at most 200
cycles after the later of the record and the response, not counting cycles
in which a completion record waits to be written. If the tracking cache has
not yet taken the page's update by then, the context is free when it does.
While all 24 entries are held, a context is therefore free or held by a
page whose last record has been written, and each held entry belongs to a
page in its first step or to a page that moves into the next free context
and frees its entry. A first read of an ``auto`` job therefore waits for an
entry at most until a first step ends or such a context is free again,
never for a recovery to end. The first reads and program requests behind it
wait with it.

A job with a soft policy leaves the order of first reads when it reaches
its head and waits for its context in a queue of soft jobs (see recovery).
A soft job waiting for a context holds back no first read or program
request.

For policy ``soft1`` to ``soft3`` the block sends no hard read. It recovers
each selected codeword directly with a soft sequence of 1 to 3 delta pairs
and the job's LLR table, centred on the tracking entry when ``TKN_RLT`` is 1,
``RR_SPLIT.TRACK_EN`` is set and the entry is valid, and on the default
levels otherwise. The entry is looked up when the job takes its recovery
context, and its code is expanded into offsets right after the lookup. That
set is the centre of every selected codeword, however long they wait for the
soft decoder and whatever commits, flushes or learned-set writes follow. With ``TKN_SOFT=0`` such a job reads nothing and
each codeword completes uncorrectable with the unsupported flag and
``READS`` 0.

The channel read stream
~~~~~~~~~~~~~~~~~~~~~~~

The channel controller must follow these rules.

- Every request gets exactly one response. For a good read the controller
  first delivers every requested codeword, in increasing index order, each
  as 1,160 beats with ``s_rd_tlast`` on the last, and then the OK response.
  The response is sent only after the last beat of the read has been
  accepted.
- A failed read returns a FAIL response and no data.
- Reads to one die return in request order. Codewords of reads to different
  dies may interleave, but only at codeword boundaries.
- ``s_rd_tid`` and ``s_rd_tuser`` are sampled on the first beat of each
  codeword and ignored on its other beats.

The block drives ``s_rd_tready`` from a register. It is low in reset, rises
at the first clock edge after reset and stays high at one beat per cycle.
It drops only while a hard codeword waits for a hard slot, one cycle after
the wait starts, and the block holds the beats it has taken by then.
A hard codeword takes one of the four hard slots within its first column
block and waits at that block's last beat (beat 7) until it has one. It
holds the slot until output has read its last data beat, or until output
finds that nothing is to be written. A bit-flipping decode holds a second
slot for its decision word and frees the received word's slot when it ends.
While the decoder is idle and a codeword waits for it, the last free slot is
kept for that decode. A slot taken by a codeword that is then discarded
stays with ingest for the next hard codeword.

The block accepts a tag again only after it has sent a new request with it.
A tag is free from the moment its response is accepted. The block never has
two requests outstanding with one tag.

Stream errors
~~~~~~~~~~~~~

A codeword is discarded alone when its first beat names a tag with no
outstanding read, when its index is not in that read's mask, when its index
was already delivered intact for that read, when ``s_rd_tlast`` comes before
beat 1,159 (a short codeword ends at that beat), or when beat 1,159 has no
``s_rd_tlast`` (all beats up to and including the next ``s_rd_tlast`` are
discarded). Each discarded codeword increments ``CNT_STREAM_ERR`` and sets
the ``STREAM_ERR`` interrupt. A discarded codeword leaves no trace in the
decoders or the statistics.

When a read's OK response arrives, every requested codeword that was not
delivered intact is asked for again in one new request with a new tag, if
its caps allow. The codewords that were delivered are not read again.

Repeats and caps
~~~~~~~~~~~~~~~~

A codeword is read at most 1 + 16 + 7 times: its first read, at most 16 hard
re-reads and at most 7 soft reads. The cap is checked before every request,
repeats included, per codeword. The first step allows one repeat of the
first read, after a FAIL or after the codeword was not delivered intact; it
counts as a hard re-read. The repeat is still a first-step read: a codeword
that succeeds on it completes as ``CLEAN`` or ``CORRECTED`` with
``LEVEL_CODE`` 17, and the tracking cache is not updated. A codeword that
fails its first step again (a second FAIL or a second stream error)
continues as a failing codeword with the read-failure flag noted: policy
``auto`` enters recovery, policy ``hard`` completes uncorrectable with the
read-failure flag.

Hard decoding
-------------

At the last beat of a codeword the block knows its raw ones count (on the
scrambled data) and its syndrome. It decides in this order.

1. Erased: a raw ones count of at least ``18560 - ERASE_THR`` completes the
   codeword as ``ERASED`` on any hard read. No data is written.
2. Clean: a zero syndrome goes to the CRC check.
3. Otherwise the codeword is decoded by bit flipping.

Bit-flipping decoder
~~~~~~~~~~~~~~~~~~~~

The decoder keeps a decision word ``d`` (initially the received word ``r``)
and the syndrome ``S`` of ``d``. An iteration visits the column blocks in
order 0 to 144, and within each the 128 bits together. Flips of a column
block update ``S`` before the next column block is evaluated. For bit ``n`` of
column block ``j`` with column weight ``w``, ``u`` is the number of
unsatisfied checks among the ``w`` checks of bit ``n``, taken on the current
``S``, and ``x`` is 1 when ``d[n]`` differs from ``r[n]``.

- An information bit (``w`` = 4) flips when ``u >= 1`` and
  ``u + x >= T``, where ``T`` is the iteration's threshold.
- A parity bit (``w`` = 3 or 2) flips when ``u = w``, or when ``x = 1`` and
  ``u >= 1``, or, in a sweep iteration and for ``w`` = 2, when the check of
  its lower row (row ``t - 1`` of column ``130 + t``) is unsatisfied.

The sweep rule resolves runs of errors along the parity staircase, which no
local vote can see, and is meant for iterations that start with very few
unsatisfied checks.

The syndrome weight ``W`` is the number of unsatisfied checks. The threshold
and the sweep flag of iteration 1 are selected by the weight of the initial
syndrome. Those of iteration ``k >= 2`` are selected by the weight after the
flips of column block 129 of iteration ``k - 1`` were applied (the
information part of the previous iteration, without its parity columns).
Selection takes the first entry ``e`` of ``BF_THR[0..7]`` with
``W <= BF_THR[e].WMAX`` and uses its ``THR`` and ``SWEEP``; if there is
none, entry 7's.

Decoding succeeds as soon as ``S`` is zero after the flips of some column
block of iteration ``k``; the reported iteration count is ``k``. Because
every flip rule needs an unsatisfied check, no bit changes once ``S`` is
zero. After iteration 8 with a non-zero ``S`` the decode fails, with
iteration count 8. The corrected-bit count is the number of bits where
``d`` differs from ``r``.

CRC check and output
~~~~~~~~~~~~~~~~~~~~

A codeword with a zero syndrome (clean or decoded) is checked against its
CRC before anything is written. While it checks the CRC, the block reads
words 2 and 3 of the job's descriptor from the job ring. On a match it
writes the 2,048 sector bytes to
``DATA_ADDR + 2048*k`` and the 32 metadata bytes to ``META_ADDR + 32*k``,
in bursts of at most 16 beats that never cross a 4 KB boundary, and after
all responses writes the completion record. On a mismatch nothing is
written, an error on the descriptor read is ignored, and the codeword
continues as below.

A codeword whose decode failed or whose CRC did not match continues by
policy: ``hard`` completes it as ``UNCORRECTABLE`` (decode failed) or
``CRC_MISMATCH``; ``auto`` enters recovery. A codeword that reaches the end
of recovery without success completes as ``CRC_MISMATCH`` if any of its
reads decoded to a zero syndrome with a CRC mismatch, and as
``UNCORRECTABLE`` otherwise, with the read-failure flag if any of its reads
failed.

Recovery
--------

The recovery sequencer takes pages with failing codewords, up to 8 at once,
one context per page. An ``auto`` page waits for its context from the cycle
after its first step has ended with a failing codeword, that is after the
responses to its first read and to the repeat, if any, have been accepted
and each of its codewords has had its outcome or has been given up. Waiting
pages take free
contexts in the order of their first reads, and a page still in its first
step holds back no later page. A job with a soft policy takes a context only
when no page is waiting for one, and soft jobs take contexts in job order
among themselves. Each context tracks the page's failing
codewords, and every re-read asks only for those, except the probes of
valley search (below). Policy ``auto`` walks the steps below and stops for
each codeword at its first success. Every hard re-read is decoded like a
first read and can succeed at any step.

1. Tracking read at the offset code cached for the die and block group, when
   ``TKN_RLT=1``, ``RR_SPLIT.TRACK_EN`` is set and the entry is valid.
2. Retry walk over entries 0 to ``RR_SPLIT.RETRY_MAX`` - 1 of the retry
   table in order, skipping an entry whose offsets equal those of a set
   already tried for the page. A skipped entry counts toward ``RETRY_MAX``.
3. Valley search (below).
4. Soft decode of each codeword still failing, one at a time in increasing
   codeword index. Not with ``TKN_SOFT=0``.

Every hard re-read of a page has an offset code and a full set: the seven
offsets that its table operation read for the code, on all seven levels.
For a retry entry that is the entry as the scan or expansion read it from the
active table, for code 16 the die's learned set as read, and for code 17 all
zero. A read sends its full set on the levels that its step uses
(``PAGE_LEVELS`` of the page type, as the step took it) and 0 on every other
level. Whenever a step uses the set of an earlier read (as a tried set, the
valley base, the soft centre or the set of a repeat), it takes that read's
full set as it was kept when the read was made and applies its own levels.
The retry table and the learned set are never read again for it, so no
number of retry-table commits or learned-set writes changes it.

The sequencer looks up the retry table in a table unit, one operation at a
time (see retry-table commits): the expansion of an offset code into its
full set, for a tracking read or the centre of a job with a soft policy, or
a scan of the retry walk for its next entry. A scan starts at the entry after
the walk's previous retry read (entry 0 at the start of the walk) and
chooses the first entry below ``RETRY_MAX`` whose offsets on the walk's
levels differ from those of every tried set of the page. If no such entry is
left, the walk ends without that read, which is not counted.

The tried sets of a page are the default levels (all offsets 0), the full set
of the tracking read when one was made, and the full set of every retry read
already made. The scan compares each candidate entry with each of them on the
walk's levels, never with an entry of the table read again by its number.

The repeat of a hard re-read (see read failures during recovery), that of the
tracking read included, is neither chosen nor expanded again. It sends exactly
the offsets and the offset code of the read it repeats, whatever commits take
effect between the two, and the set of a repeated tracking or retry read stays
a tried set. For example, a page's tracking entry names retry entry 0, which
holds set F, and the tracking read at F gets a FAIL. A commit then puts an
untried set M into entry 0 and F into entry 1, before the repeat is sent. The
page reads the default levels, F, F (the repeat, code 0), M (entry 0) and then
entry 2, because entry 1 holds F, which was already tried.

Every failing codeword keeps one best read: the offset set, code,
syndrome weight and raw ones count of its read with the lowest syndrome
weight so far. The first read, the tracking read and the retry reads can
become the best read, and a later read replaces it only with a strictly
lower weight, so of two reads with equal weight the earlier one is kept.
Probes and the final valley read never become a best read. A read in which
the codeword got a FAIL or was not delivered intact leaves its best read
unchanged. A best read keeps the code and the full set of its read.

The soft sequence of a codeword is centred on the full set of the valley
read (offset code 16) when valley search made its final read. Otherwise it is
centred on the codeword's own best read, with that read's code and full set,
or, if the codeword has none, on the best read of the pilot (see valley
search). If the pilot has none either, the centre is the default levels
(offset code 17). The soft sequence sends the centre on the levels that it
latched (see soft decoding). A retry-table commit or a learned-set write
after the best read never moves the centre, however many of them take effect
while the codeword waits for the soft decoder.

Offset codes
~~~~~~~~~~~~

An offset code names a read-level set: 0 to 15 is that retry table entry, 16
is the die's learned set, 17 the default levels (all offsets 0), and 8'hFF
none. The request carries the expanded offsets. The page-level table
``PAGE_LEVELS`` says which of the 7 levels each page type uses. Offsets of
levels that the page type does not use, as the read's step took
``PAGE_LEVELS``, are sent as 0. A completion record reports the code and the
offsets of its winning read as that read's request sent them.

Valley search
~~~~~~~~~~~~~

The base is the full set of the best read of the page's pilot codeword, the
lowest-index codeword failing when valley search starts, whatever levels the
steps before it used. Valley search treats the page type's levels one at a
time, in increasing level order, with the other levels at the base. For level
``L`` it makes ``P = RR_SPLIT.PROBES`` probe reads (2 or 4) at
``base_L + m * STEP``, one at a time in increasing offset order, for
``m`` = -P/2 to -1 and then 1 to P/2 (with 4 probes, ``m`` = -2, -1, 1, 2).
Together with the base read, that gives ``P + 1`` points in offset order and ``P``
differences of the pilot's raw ones counts between neighbours. The interval
with the smallest absolute difference (the first in offset order on a tie)
holds the valley, and the level's new offset is the interval's lower end plus
``STEP / 2`` (rounded down). A probe in which the pilot was not delivered
intact, or got a FAIL, gives both its intervals the largest difference, and a
probe is never repeated. A level whose intervals all carry the largest
difference keeps its base offset. Probe offsets and valley results saturate
to -128 and +127. Each probe requests the failing codewords and the pilot.
After all levels, one final read is made at the valley set (the base with
each level of the page type at its new offset), and the offsets of the page
type's levels (and only those) are written to the die's learned set.

The base read's point is the pilot's raw ones count of its best read. The
pilot is fixed when valley search starts. If the pilot succeeds during
valley search, the search ends at once: no further probe and no final read
are made, no valley result is written to the learned set, and the codewords
still failing go on to the soft step.

A codeword that succeeds on a probe or on the final read completes as
``RECOVERED`` with ``LEVEL_CODE`` 16 and the offsets of that read, and its
tracking entry is updated with code 16. A success on a probe (a written
codeword, not an erased one) also writes the probe's offsets, on the page
type's levels only, to the die's learned set, so that code 16 names the
offsets that succeeded, as it does after the final read. This holds with
``TKN_RLT=0`` too. A later probe success or valley result of the die writes
the learned set again, and a tracking entry with code 16 then names the new
set. Writes of different pages to one die's learned set take effect one
after the other, each on the levels of its own page type, in the order in
which the sequencer makes them: a probe success when its outcome is served,
and a valley result at a free moment between the response to the search's
last probe and the request of its final read. Two valley results of one die
whose windows overlap therefore take effect in a free order.

The 16 hard re-reads are split by ``RR_SPLIT``: 1 tracking read, at most
``RETRY_MAX`` retry reads, ``P`` probes per level and 1 final valley read.
The retry walk stops early when another retry read would leave the page's
lowest-index failing codeword fewer hard re-reads than valley search needs
(``P`` per level of the page type, plus 1). Valley search runs only when its
pilot has a best read and room for all of its reads, and is skipped
otherwise. A step that would exceed the cap of any of its codewords reads
only the codewords with room left.

The tracking step, the retry walk and valley search each take ``RR_SPLIT``
and ``PAGE_LEVELS`` as they were when the response to the page's latest read
before the step was accepted, and keep those values for the whole step. That
read is the first read for the tracking step, the tracking read for the retry
walk (the first read when no tracking read was made), and the walk's last
read for valley search (again the latest earlier read when the walk made
none), and a repeat counts as the latest read. A write whose access phase ends in the cycle in which that
response is accepted (``s_rsp_valid`` and ``s_rsp_ready`` high), or earlier,
takes effect for the step. A later write does not, however long the step then
waits for outcomes, the table unit or the completion port before its first
read or table operation. For example, a write of ``RR_SPLIT.STEP`` one cycle
after the response to the last retry read of a walk is accepted leaves the
probes of the valley search that follows at the old step. A soft sequence
latches its own settings when it starts (see soft decoding).

Read failures during recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hard re-read that got a FAIL, or in which a failing codeword was not
delivered intact, is repeated once for those codewords if the cap allows.
Probes are never repeated. What follows depends on the response to the last
attempt, the repeat or the read that could not be repeated:

.. list-table::
   :header-rows: 1

   * - Read
     - After a FAIL
     - After an OK with a codeword not delivered intact
   * - Tracking read
     - Retry walk
     - Retry walk
   * - Retry read
     - Valley search (the walk ends)
     - Next retry entry
   * - Probe
     - Next probe
     - Next probe
   * - Final valley read
     - Soft step
     - Soft step

A FAIL on the centre read of a soft sequence ends that codeword's soft
sequence, and it completes as below. A FAIL on an offset read of a soft
sequence ends the soft reads, and the decoder runs on the reads merged so
far.

A codeword's record is written at its outcome, so the last record of a page
can be written before the response to the page's last read arrives. That
response is still accepted. It writes no record and starts no read, the
read's tag is free from then on, and the page keeps its recovery context
until it has arrived.

Retry-table commits
~~~~~~~~~~~~~~~~~~~

Writing 1 to bit 0 of ``TABLE_COMMIT`` makes a retry commit pending. It takes
effect only between two operations of the sequencer's table unit, which
serves the retry-table lookups of every page in recovery one at a time: the
expansion of an offset code, the scan of a retry walk for its next entry, the
read of a kept set for a valley base, and the write of a valley result to a
learned set. No scan straddles a commit and no scan is started again. When
the commit takes effect, the shadow table becomes the active table and the
tracking cache starts its commit sweep.

A pending commit takes effect before the table unit starts its next
operation, and an operation that waits when a commit takes effect starts
before another commit can take effect, so commits written back to back never
stop a walk. A commit therefore waits at most for the one operation in
progress, the longest of which is a scan, and it takes effect at most 80
cycles after the access phase of its write. Bit 0 of ``TABLE_COMMIT`` reads 1
while a retry commit is pending, from the cycle after the write's access
phase until the commit takes effect. A ``TABLE_COMMIT``
write while a commit is pending makes no second commit. A write to
``RETRY_LO`` or ``RETRY_HI`` while a commit is pending waits, with ``PREADY``
low, until the commit has taken effect, so a commit copies exactly the shadow
table of the time of its ``TABLE_COMMIT`` write and the waiting write goes
into the next commit.

A commit follows a read when it takes effect after the table operation that
gave the read its offsets: the expansion of the code of a tracking read, or
the scan that chose a retry read. The repeat of a read has the operation of
the read it repeats. The soft centre of a job with a soft policy has the
expansion of its tracking entry as its operation. The first read and the
reads of valley search have none, and no commit follows them.

Service bound
~~~~~~~~~~~~~

The sequencer serves the events of the pages in recovery one at a time: the
responses and decoder outcomes of their reads, tracking lookup and
retry-table results, and the end of each soft sequence. The responses and
outcomes of a first step never wait for a context, because the page's
first-step entry takes them. An event that cannot
complete a codeword is served within 64 cycles after it arrives. An event
that can (an outcome that is written or erased, or the end of a soft
sequence) is served within 64 cycles, not counting cycles in which the
previous completion record of a page in recovery waits to be written. The
response to a read of a page in recovery never waits for the sequencer: it is
accepted in the cycle it is offered. It waits only behind a held response of
a job with policy ``hard``, and for one cycle in the state of the batch queue
described below. Events of different pages that arrive together are served
in a free order.

A response of a job with policy ``hard`` is held when it ends the first step
of a codeword without a decode (the codeword had its repeat and was again not
delivered intact, or got a FAIL) while 8 earlier such responses, or
soft-policy jobs admitted with ``TKN_SOFT=0``, still have records waiting to
be taken for the completion ring. The block keeps these 8 in its batch
queue. While a response is held, ``s_rsp_ready`` stays low, at most until 32
further records of read and write jobs have been written to the completion
ring, besides any records of invalid descriptors, so the wait depends only on
the completion ring's writes. A halted completion ring holds it until the
ring is resumed.
No valid descriptor is admitted while the 8 places of the batch queue are
taken. With ``TKN_SOFT=0`` a soft-policy job takes its place when it is
admitted, at the earliest three cycles after the last beat of its descriptor
is accepted.
Records go to the completion ring through two write places and one waiting
place. A write place holds a record until its write gets an OKAY response (a
failed record until ``CTRL.CQ_RESUME`` has written it again). The waiting
place holds a record of a read or write job until a write place is free and
no record of an invalid descriptor waits for one. A record is taken when the
waiting place is empty, or in the cycle in which the record there moves on.

The block sets ``s_rsp_ready`` one cycle ahead, before it sees the tag of the
response it takes. While the batch queue is full and a repeat of a ``hard``
job's first read is outstanding with a codeword not yet delivered intact,
``s_rsp_ready`` is therefore low. A response offered in that state waits one
cycle and is accepted in its second cycle, unless it is held as above. A
response whose codewords were all delivered is never held longer than that
cycle. A codeword counts as delivered intact from the cycle after its last
beat is accepted. A response must stay on the port unchanged until it is
accepted.

Soft decoding
-------------

A soft sequence reads one codeword at the centre set ``C`` and then at
``C - D1``, ``C + D1``, ``C - D2``, ``C + D2``, ``C - D3``, ``C + D3`` on
every level the page type uses, for as many pairs as the policy gives
(``soft1`` to ``soft3``; policy ``auto`` uses 3). ``D1`` to ``D3`` come from
``SOFT_DELTA``, and the page type's levels from ``PAGE_LEVELS``, both as
they were when the sequence started. Soft reads have sense 1 and a mask with
the one codeword.
An offset of a used level is the centre offset plus or minus the delta,
saturated to -128 and +127; levels the page type does not use are sent as 0.
The block has at most one soft read outstanding. After the response to the
last soft read of a sequence, the block converts the bins, or frees the
soft working set when the centre read failed, only once ingest holds no
beat of its soft reads and the last of them has been merged. A beat counts
as held from the cycle after it is accepted on ``s_rd_tready``, including
while it waits behind a hard codeword that waits for a hard slot, so the
conversion or the release can wait for as long as that hard codeword waits.

The block runs one soft sequence at a time. Pages that reach the soft step,
and jobs with a soft policy, wait in the order in which they reach it, and
the codewords of a page follow one another in increasing index. A sequence
starts when the previous sequence of every page has ended and the sequences
ahead of it in that order have started, whether or not the soft working set
is free. It latches ``SOFT_DELTA`` and ``PAGE_LEVELS`` when it starts, then
waits for the soft working set, and its first request is the centre read.
Its centre is fixed before it starts (see recovery) and does not change
while it waits.

A soft read that is not delivered intact counts as a FAIL at its position
and is not repeated. After the reads, the decoder runs on the LLRs of the
merged bins, and on success the codeword completes as ``RECOVERED`` with
``DECODER`` 2, the decoder's iteration count, the corrected-bit count from
the read-back of the bins, and the centre set as the centre read sent it, on
the sequence's latched levels, as the winning read-level set.

Bins
~~~~

For each bit, ``h`` is the descrambled centre-read bit, and the level starts
at 3. Each offset read of pair ``k`` (1 to 3) whose descrambled bit differs
from ``h`` lowers the level to ``k - 1`` if that is lower. The bin is
``4*h + level``. A soft read that is not delivered intact leaves no trace in
the bins.

LLR conversion
~~~~~~~~~~~~~~

The job's LLR table maps each bin to a 4-bit sign-magnitude entry (bit 3 set
for negative, bits 2:0 the magnitude ``e``). Positive values favour bit 0.
The table's entry for bin ``b`` is bits ``4*b + 3`` to ``4*b`` of its
register.

The builder converts the entry into the decoder's initial APP value. Its
magnitude is ``e`` for ``e`` up to 3 and ``2*e - 3`` above, so the entries 0
to 7 give 0, 1, 2, 3, 5, 7, 9 and 11. Its sign is that of the entry, and a
negative zero gives 0. The small magnitudes keep unit steps for the
unreliable bins, and the reliable bins reach 11, which leaves room for the
check messages within the clipping of ``Q``. For example, the reset table
``0xFDB97531`` gives +1, +3, +7, +11 for bins 0 to 3 and -1, -3, -7, -11 for
bins 4 to 7.

A conversion starts in the cycle t in which the builder accepts the
sequencer's request (``rrs_sfb_conv_valid`` and ``sfb_rrs_conv_ready`` both
high). The builder reads the job's active table from ``tkn_reg`` in cycle
t+1 and holds it in its own register from cycle t+3 until the conversion
ends. An LLR commit (``COMMIT`` bit 1) whose write lands in cycle t or
earlier is in that table. A commit that lands in cycle t+1 or later is used
from the next conversion on.

The builder's ready comes from a flop. It is high in a cycle only if, in the
previous cycle, the working set was being built, no soft read was in
progress or starting and every spill write of the previous conversion had
been answered. It drops in the cycle after the request is accepted and rises
again only after that conversion has written its last column, so no column
is converted with an earlier table. Because the ready sees the working set
and the soft reads one cycle late, the sequencer requests a conversion only
after the last soft read has ended and never in the cycle after it releases
the working set. A soft read that starts in the cycle of an accepted request
is not taken.

Layered min-sum
~~~~~~~~~~~~~~~

The decoder keeps a 7-bit two's-complement APP value ``L`` per bit, clipped
to -63 to +63, initialized to the converted LLR. Each row block of the base
matrix is a layer, processed in the order of ``TKN_CODE_LAYER_ORDER`` in the code include, and
within a layer the circulants follow the include's edge order. For each check
``c`` of the layer and each bit ``v`` of the check, with the stored message
``R(c,v)`` (initially 0):

1. ``Q = L(v) - R(c,v)``, clipped to -31 to +31.
2. ``m1`` and ``m2`` are the smallest and second-smallest ``|Q|`` over the
   check's bits, ``idx`` the edge position of the first smallest in edge
   order, and ``sgn`` the XOR of the sign bits of the check's ``Q`` values
   (zero counts as positive).
3. The scaled magnitudes are ``s1 = min(15, (3*m1 + 1) >> 2)`` and
   ``s2 = min(15, (3*m2 + 1) >> 2)``.
4. The new message is ``R'(c,v) = (sgn ^ sign(Q(v))) ? -M : M`` with
   ``M = s2`` at ``idx`` and ``s1`` elsewhere.
5. ``L(v) = Q + R'(c,v)``, clipped to -63 to +63.

The hard decision of a bit is 1 when ``L < 0``. Each layer has a flag. After
a layer's step 1, the flag is set if all of the layer's checks are satisfied
by the hard decisions of the ``L`` values the layer read; after step 5, the
flags of every layer that contains a bit whose hard decision changed are
cleared. The flags start clear for every codeword. Decoding succeeds when
all 15 flags are set after the step 5 of a layer, and the iteration count
is the iteration in progress (1 to 20). The decisions are then those of the
``L`` values after that layer. The layers run strictly in this order as
seen at the ports: a decoder that overlaps two layers gives the same
values, flags, decisions and iteration count. After iteration 20 a check of
all layers on the final decisions decides success; it does not count as an
iteration. The corrected-bit count is the number of bits whose decision
differs from ``h``. On success the bins are read back to count, per bin, the
bits and the bits whose decision differs from ``h``.

Bin spill
~~~~~~~~~

During conversion the bins are written to the scratch area at ``SCRATCH``,
870 beats of 8 bytes. Column block ``j`` takes beats ``6*j`` to ``6*j + 5``.
The bin of bit ``128*j + k`` is in bits ``3*k + 2`` to ``3*k`` of the
384-bit value of the column, whose bits ``64*b + 63`` to ``64*b`` form beat
``6*j + b``. The read-back reads the same beats after every spill write has
been answered. An error response on a spill write makes the bins in memory
unusable, so the read-back is skipped, and the spill still writes every beat.
An error response on a read-back repeats the whole read-back once. A pass
offers no new read burst after the cycle of its first error response, and
the repeat starts once every burst already offered has returned its last
beat. In both cases, if no clean read-back
remains, the bin counters are not changed, and the completion carries the
statistics-missing flag with ``CORR_BITS`` 0.

Tracking cache
--------------

The tracking cache holds 1,024 entries, one per die and block group. The
block group of a row is ``(ROW >> RLT_CFG.SHIFT) mod 128``. An entry holds a
valid bit, an age bit and an offset code. It is written only when a read of
the recovery ladder (tracking, retry, probe or final valley read) or a soft
decode of the die and group succeeds, with the winning code, and it is then
valid and young. The first read and its repeat never write it, nor does an
erased codeword. An aging tick (``RLT_AGE`` period or a write to
``RLT_AGE_NOW``) starts a sweep that marks young entries old and invalidates
old ones. ``RLT_FLUSH`` starts a sweep that invalidates the 128 entries of one
die. A retry-table commit starts a sweep that invalidates every entry whose
code names a retry entry.

An update whose code names a retry entry is dropped when a retry-table commit
follows its winning read (for a soft decode, the read or the tracking entry
that gave its centre) as the recovery section defines it, since the code may
no longer name the offsets that were read. An update is also dropped when an
``RLT_FLUSH`` of its die came after its winning read was sent, or, for a soft
decode, after its sequence started. The repeat of a hard re-read sends the
offsets of the read it repeats, so for both rules it counts as that read. A
repeat that succeeds after a commit therefore updates no entry when its code
names a retry entry, even if the repeat itself was sent after the commit.

Operations meeting on one entry are ordered as follows. A sweep is atomic
for the entries it covers. While an aging or commit sweep runs, or a flush of
all 8 dies, lookups return a miss, and updates wait until the sweep ends and
are then applied, except that an update naming a retry entry made during a
commit sweep is dropped. While a flush of fewer dies runs, the cache takes no
lookup or update, so each one is made after the flush. When the cache takes
a lookup and an update of the same entry in the same cycle, the lookup
returns the entry as it was before the update (a miss, or the code of an
earlier update). A sweep requested while one runs starts when it ends;
requests of the same kind are merged.

A sweep starts in the cycle after its request, or in the cycle after the last
cycle of the sweep that runs. A write to ``RLT_FLUSH`` or ``RLT_AGE_NOW``
makes its request in the cycle after its ``pready``, and a retry commit in
the cycle after it takes effect, so such a sweep starts two cycles after the
write or commit at the earliest. When sweeps of several kinds wait, the commit
sweep starts first, then the flush, then aging. Flushes that wait together
become one sweep of their dies. Every sweep has a fixed length:

.. list-table::
   :header-rows: 1

   * - Sweep
     - Covers
     - Cycles
   * - Aging
     - Every entry
     - 514
   * - Retry-table commit
     - Every entry
     - 514
   * - ``RLT_FLUSH``
     - The 128 entries of each flushed die
     - 2 + 32 per die

After reset the cache runs a flush of all 8 dies, from the first cycle after
reset for 258 cycles, so it starts empty. ``RLT_FLUSH[31]`` is set while a
sweep runs or waits. With ``RLT_AGE`` = ``P`` non-zero, an aging tick occurs
every ``P`` cycles. The count starts at zero after reset and after each tick
and stays at zero while ``RLT_AGE`` is 0, and if you lower ``RLT_AGE`` below
the count, the tick occurs in the next cycle.

The recovery sequencer looks an entry up when a context starts its tracking
step and updates it when a re-read or soft decode succeeds. A lookup or
update is made in the cycle the cache takes it, and the lookup's result
returns two cycles later, in order, with offset code 0 on a miss. A lookup
returns the entry as every earlier update and every ended sweep left it. An
update made while no sweep covers its entry is seen by every later lookup. An
update made while a covering sweep runs waits. It is applied right after the
sweep's last cycle, before any sweep that waits, so an update waits for one
sweep at most and the next sweep covers it. An update naming a retry entry
(codes 0 to 15) made during a commit sweep is dropped at once, so no such
update waits for a commit sweep. A waiting update is therefore never aged by
the sweep it waited for.

Applying a waiting update moves no sweep. The first two cycles of every
sweep change no entry, and the cache writes the update in them, so a sweep
that waits still starts in the cycle after the last cycle of the sweep
before, with the lengths in the table above. An update taken in the first
cycle of an aging or commit sweep, for example, is written in the two cycles
after that sweep's last cycle, and the next update can be taken 516 cycles
after it, even when the sweeps run back to back.

The cache holds one update. An update is written in the two cycles after it
is taken, or after the last cycle of the sweep it waited for. The cache holds
off lookups in those two cycles, unless a sweep of every entry runs (the
lookup then misses). It holds off further updates while one waits or is being
written, and every lookup and update while a flush of fewer than 8 dies runs.
Whether the cache takes a request depends only on its own state, never on the
request's die, row or code.

Write jobs
----------

A write job programs one page of eight codewords. The block sends a program
request (op 1, sense 2, mask 8'hFF, offsets 0) with a new tag, then takes
eight sectors of 260 beats from the host write stream, inserts the CRC into
metadata bytes 28 to 31, encodes and sends each codeword as 1,160 scrambled
words on the channel write stream with ``m_wr_tid`` set to the tag. The
channel controller must send the program response only after it has accepted
the last beat of codeword 7. Write jobs consume the host stream
in job order, eight sectors each. The job's codewords complete when the
program response has arrived. While the host write stream and the channel
write stream are always ready, ``m_wr_tvalid`` has no idle cycle between two
codewords of a page (the largest gap is 0 cycles).

A host sector with ``s_host_tlast`` on a beat other than 259 is misframed.
The block ends the sector at its ``s_host_tlast`` (a long sector's extra
beats are discarded, a short sector is padded with zero bytes), inverts the
CRC it inserts, sets the ``HOST_ERR`` interrupt and completes that codeword
as ``UNCORRECTABLE`` with the invalid flag, and with the read-failure flag
too when the program fails. Misframed data is never programmed with a valid
CRC.

Register map
------------

All registers are 32 bits. Reset values not given are 0. Access RW is read
and write, RO read only (writes ignored), WO write only (reads 0), W1C write
one to clear.

An access has one setup phase and an access phase of one or more cycles,
and it ends in the cycle in which ``pready`` is high. ``pready``, ``prdata``
and ``pslverr`` come from registers of the block, and ``prdata`` and
``pslverr`` are 0 in every cycle in which ``pready`` is low. The wait
states of an access, the cycles of its access phase with ``pready`` low,
depend only on its address.

.. list-table:: Wait states
   :header-rows: 1

   * - Offsets
     - Registers
     - Wait states
   * - 0x2C0 to 0x2FC
     - ``LEARNED_LO``, ``LEARNED_HI``
     - 2
   * - 0x300 to 0x334
     - Completion and decoder counters
     - 2
   * - 0x380 to 0x3BC
     - ``BIN_BITS``, ``BIN_FLIPS``
     - 2, also in a build without the soft units
   * - 0x100 to 0x17C, write
     - ``RETRY_LO``, ``RETRY_HI``
     - 0, or more while a retry commit is pending (see below)
   * - Every other offset, mapped or not
     -
     - 0

The block selects the read data of every other register in the setup phase
(``psel`` high, ``penable`` low). A read therefore returns the value that
the register holds in the setup cycle. A change made in the access cycle
itself, such as ``CQ_TAIL`` advancing or an ``IRQ_STATUS`` bit being set, is
not in the returned value and shows at the next read. The learned sets and
the counters are held in other units of the block. A read of one of them
returns the value that it holds in the first wait state, so a count made in
the setup cycle is included. A write to these read-only ranges is ignored
and takes the same two wait states. In a build without the soft units the
bin counters read 0.

The block starts to serve an access in any cycle in which ``psel`` is high,
``pready`` is low and no access is being served. An access whose setup
phase, or part of whose access phase, falls in a reset of the block is
therefore served after the reset as if the first cycle after the release
were its setup phase: ``pready`` is high in the second cycle after the
release, or in the fourth for a range with two wait states, and a read
returns the value of that first cycle.

No read has a side effect: reading a register never changes it or any other
state of the block. A write takes effect at the end of the cycle in which
``pready`` is high, and every read whose setup phase comes after that sees
it. This includes the effects that the block applies one cycle later. The
counters at 0x300 to 0x334 read 0 after a ``STATS_CLEAR`` of bit 0, the bin
counters read 0 after a ``STATS_CLEAR`` of bit 1, and in a build with the
tracking cache ``RLT_FLUSH`` reads busy after a write to ``RLT_FLUSH`` or
``RLT_AGE_NOW`` and after a write of ``TABLE_COMMIT`` bit 0, until the sweep
has finished.

The shadow tables (``RETRY``, ``LLR``) take effect through ``TABLE_COMMIT``.
An LLR commit (bit 1) copies the eight shadow LLR tables into the active
ones at the end of its write. A retry commit (bit 0) is held pending, and
``TABLE_COMMIT`` bit 0 reads 1, until the recovery sequencer takes it
between two operations of its table unit, within the bound given under
retry-table commits. At the take the active retry table becomes the shadow.
From the next cycle bit 0 reads 0 and ``RETRY_ACT`` shows the new table. A
retry commit written while one is pending merges with it, so the sequencer
sees one commit. A write to the retry shadow while a retry commit is pending
waits with ``pready`` low until the commit has been taken, so a commit
copies exactly the shadow as it was when ``TABLE_COMMIT`` was written. Reads
of the shadow and writes elsewhere do not wait.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x544B4E31
   * - 0x004
     - ``BUILD``
     - RO
     - [0] ``SOFT``, [1] ``RLT``, [11:8] dies (8), [21:16] job entries (32),
       [29:24] tags (32)
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``, [1] ``DRAIN``; [8] ``JQ_RESUME`` and [9] ``CQ_RESUME``
       read 0, and writing 1 clears the halt
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``IDLE`` (no job in flight, no fetched descriptor waiting for
       admission, no AXI or channel transfer open and no stray codeword
       being discarded), [1] ``JQ_HALTED``, [2] ``CQ_HALTED``, [13:8] jobs
       in flight, [19:16] recovery contexts in use (pages in recovery and
       jobs with a soft policy that hold one, not pages in their first step
       or jobs waiting for a context)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [0] ``CQ_POST``, [1] ``JQ_ERR``, [2] ``CQ_ERR``, [3] ``STREAM_ERR``,
       [4] ``DRAINED``, [5] ``HOST_ERR``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x020, 0x024
     - ``JQ_BASE_LO``, ``JQ_BASE_HI``
     - RW
     - Job ring base, bits 4:0 read 0. ``JQ_BASE_HI`` keeps and reads back all
       32 bits, and only the bits below ``TKN_ADDR_W`` address memory
   * - 0x028
     - ``JQ_SIZE``
     - RW
     - [3:0] log2 of the entries (1 to 12; 0 is no ring)
   * - 0x02C
     - ``JQ_HEAD``
     - RO
     - Oldest unreleased descriptor index
   * - 0x030
     - ``JQ_TAIL``
     - RW
     - Producer index
   * - 0x034
     - ``JQ_FETCH``
     - RO
     - Next descriptor to fetch
   * - 0x040, 0x044
     - ``CQ_BASE_LO``, ``CQ_BASE_HI``
     - RW
     - Completion ring base, bits 3:0 read 0. ``CQ_BASE_HI`` keeps and reads
       back all 32 bits, and only the bits below ``TKN_ADDR_W`` address memory
   * - 0x048
     - ``CQ_SIZE``
     - RW
     - [3:0] log2 of the entries (1 to 12; 0 is no ring)
   * - 0x04C
     - ``CQ_TAIL``
     - RO
     - Published records end here
   * - 0x050
     - ``CQ_HEAD``
     - RW
     - Consumer index
   * - 0x054
     - ``CQ_RESV``
     - RO
     - Reserved records end here
   * - 0x060, 0x064
     - ``SCRATCH_LO``, ``SCRATCH_HI``
     - RW
     - Bin spill area (6,960 bytes), bits 2:0 read 0. ``SCRATCH_HI`` keeps and
       reads back all 32 bits, and only the bits below ``TKN_ADDR_W`` address
       memory
   * - 0x070
     - ``ERASE_THR``
     - RW
     - [14:0] erase threshold, reset 128
   * - 0x074
     - ``RLT_CFG``
     - RW
     - [4:0] ``SHIFT``, reset 16
   * - 0x078
     - ``RLT_FLUSH``
     - RW
     - Every write, whatever its strobes, flushes the die in bits 2:0 of the
       merged write value (die 0 when ``pstrb[0]`` is low). Read: [31] sweep
       busy
   * - 0x07C
     - ``RLT_AGE``
     - RW
     - Aging period in cycles, 0 for none
   * - 0x080
     - ``RLT_AGE_NOW``
     - WO
     - Every write is an aging tick, whatever its strobes
   * - 0x084
     - ``SOFT_DELTA``
     - RW
     - [7:0] ``D1``, [15:8] ``D2``, [23:16] ``D3``; reset 0x00080402
   * - 0x088
     - ``RR_SPLIT``
     - RW
     - [3:0] ``RETRY_MAX`` (reset 8), [10:8] ``PROBES`` (2 or 4, other values
       act as 2; reset 2), [23:16] ``STEP`` (reset 4), [24] ``TRACK_EN``
       (reset 1); reset 0x01040208
   * - 0x08C
     - ``PAGE_LEVELS``
     - RW
     - Level masks by page type, [6:0] lower, [14:8] middle, [22:16] upper,
       [30:24] SLC, bit ``l - 1`` for level ``l``; reset 0x08442A11
   * - 0x090 + 4e
     - ``BF_THR[e]``, e = 0 to 7
     - RW
     - [10:0] ``WMAX``, [18:16] ``THR``, [20] ``SWEEP``; reset 0x00130004
       for entry 0, 0x00030060 for entry 1 and 0x000407FF for the others
   * - 0x100 + 8e
     - ``RETRY_LO[e]``, e = 0 to 15
     - RW
     - Shadow offsets of levels 1 to 4, level 1 in [7:0]
   * - 0x104 + 8e
     - ``RETRY_HI[e]``
     - RW
     - Shadow offsets of levels 5 to 7, level 5 in [7:0]; [31:24] read 0
   * - 0x180 + 4t
     - ``LLR[t]``, t = 0 to 7
     - RW
     - Shadow LLR table, bin ``b`` in [4b+3:4b]; reset 0xFDB97531
   * - 0x1A0
     - ``TABLE_COMMIT``
     - RW
     - Write: [0] commit the retry table, [1] commit the LLR tables. Read:
       [0] ``PENDING``, a retry commit not yet taken (see retry-table
       commits); [1] reads 0
   * - 0x200 + 8e, 0x204 + 8e
     - ``RETRY_ACT_LO[e]``, ``RETRY_ACT_HI[e]``
     - RO
     - Active retry table
   * - 0x280 + 4t
     - ``LLR_ACT[t]``
     - RO
     - Active LLR tables
   * - 0x2C0 + 8d, 0x2C4 + 8d
     - ``LEARNED_LO[d]``, ``LEARNED_HI[d]``, d = 0 to 7
     - RO
     - Learned set of die ``d``, same layout as the retry table
   * - 0x300
     - ``CNT_CLEAN``
     - RO
     - Completions with that status
   * - 0x304
     - ``CNT_CORRECTED``
     - RO
     -
   * - 0x308
     - ``CNT_RECOVERED``
     - RO
     -
   * - 0x30C
     - ``CNT_ERASED``
     - RO
     -
   * - 0x310
     - ``CNT_UNCORR``
     - RO
     -
   * - 0x314
     - ``CNT_CRC_MISMATCH``
     - RO
     -
   * - 0x318
     - ``CNT_CORR_BITS``
     - RO
     - Sum of ``CORR_BITS`` over all read completions
   * - 0x31C
     - ``CNT_BF_DECODES``
     - RO
     - Bit-flipping decodes run
   * - 0x320
     - ``CNT_BF_ITERS``
     - RO
     - Bit-flipping iterations run
   * - 0x324
     - ``CNT_READS``
     - RO
     - Read requests sent
   * - 0x328
     - ``CNT_STREAM_ERR``
     - RO
     - Codewords discarded for stream errors
   * - 0x32C
     - ``CNT_READ_FAIL``
     - RO
     - FAIL responses of reads and programs
   * - 0x330
     - ``CNT_SOFT_DECODES``
     - RO
     - Soft decodes run
   * - 0x334
     - ``CNT_SOFT_ITERS``
     - RO
     - Soft iterations run
   * - 0x340
     - ``STATS_CLEAR``
     - WO
     - [0] clear the counters at 0x300 to 0x334, [1] clear the bin counters
   * - 0x380 + 4b
     - ``BIN_BITS[b]``, b = 0 to 7
     - RO
     - Bits decoded in bin ``b`` by successful soft decodes
   * - 0x3A0 + 4b
     - ``BIN_FLIPS[b]``
     - RO
     - Of those, bits whose decision differs from ``h``

Counters are 32 bits and saturate. The completion counters at 0x300 to
0x318 count a record when ``CQ_TAIL`` publishes it, not when its write is
answered, so they never count a record that you cannot yet read. The
counters at 0x31C to 0x334 count their events as they happen: a decode when
it ends, a read request when it is accepted, a discarded codeword when it is
discarded and a FAIL response when it is accepted. The retry
table resets to entry ``e``
having every offset equal to ``-2*(e/2 + 1)`` for even ``e`` and
``+2*(e/2 + 1)`` for odd ``e`` (-2, +2, -4, +4 and so on to +16), in both
the shadow and the active copy. The LLR tables reset to 0xFDB97531 in both
copies.

``JQ_BASE``, ``JQ_SIZE``, ``CQ_BASE`` and ``CQ_SIZE`` can be written only
while ``CTRL.ENABLE`` is clear and ``STATUS.IDLE`` is set; other writes are
ignored. A write to ``JQ_SIZE`` clears ``JQ_HEAD``, ``JQ_FETCH`` and
``JQ_TAIL``. A write to ``CQ_SIZE`` clears ``CQ_HEAD``, ``CQ_RESV`` and
``CQ_TAIL``.

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. Each
status bit is set by its event and cleared by writing 1.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - ``CQ_POST``
     - ``CQ_TAIL`` advanced
   * - ``JQ_ERR``
     - The job ring halted at a descriptor, because its fetch got an error
       response or it produces more records than the completion ring holds
   * - ``CQ_ERR``
     - A completion record write got an error response; the completion ring
       halted
   * - ``STREAM_ERR``
     - A codeword was discarded for a stream error
   * - ``DRAINED``
     - ``CTRL.DRAIN`` is set and the block became idle, or ``CTRL.DRAIN`` was
       set while the block was already idle
   * - ``HOST_ERR``
     - A host sector was misframed

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Result
   * - Stream error on a codeword
     - That codeword alone is discarded and read again if its caps allow;
       ``STREAM_ERR``
   * - Read FAIL response
     - Repeated once if the cap allows, then the ladder moves on; finally
       uncorrectable with the read-failure flag
   * - Program FAIL response
     - The job's eight codewords complete uncorrectable with the
       read-failure flag
   * - Error response on a descriptor fetch
     - The job ring halts at that descriptor (``STATUS.JQ_HALTED``,
       ``JQ_ERR``); it gets no completion. ``CTRL.JQ_RESUME`` fetches it
       again
   * - Descriptor that produces more records than the completion ring
       holds (more than ``N - 1``)
     - As for an error response on its fetch. Enlarge the completion ring
       before ``CTRL.JQ_RESUME`` (see Rings)
   * - Error response on the descriptor re-read before a codeword's data
       write
     - No data is written, the buffer is freed, and the codeword completes
       with its status and the bus-error flag
   * - Error response on a data or metadata write
     - The completion carries the bus-error flag
   * - Error response on a completion record write
     - The completion ring halts (``STATUS.CQ_HALTED``, ``CQ_ERR``); no
       record write is issued after the failing response, and writes issued
       before it complete. A record address whose ``AWVALID`` was not
       already high at the clock edge that takes the response waits for
       ``CTRL.CQ_RESUME``, which writes the failed record again and
       continues
   * - Error response on a bin spill write
     - The read-back is skipped, the bin counters are not changed and the
       completion carries the statistics-missing flag
   * - Error response on a bin read-back
     - The read-back is repeated once; if the repeat also gets one, the bin
       counters are not changed and the completion carries the
       statistics-missing flag
   * - Invalid descriptor
     - One completion per selected codeword (or one when the mask is empty)
       with status uncorrectable and the invalid flag
   * - Misframed host sector
     - That codeword is programmed with an inverted CRC and completes
       uncorrectable with the invalid flag; ``HOST_ERR``
   * - APB access to an unmapped address
     - ``pslverr`` high; a read returns 0, a write is ignored

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Hardware event and W1C of the same ``IRQ_STATUS`` bit in one cycle
     - The bit stays set
   * - ``STATS_CLEAR`` and a counter increment in one cycle
     - The counter becomes 0; the event is not counted
   * - Two writes of ``TABLE_COMMIT`` bit 0 before the recovery sequencer
       takes the first
     - One retry commit
   * - Write to the retry shadow while a retry commit is pending
     - The write waits (``pready`` low) until the commit has been taken and
       is not in that commit
   * - ``TABLE_COMMIT`` bit 0 written in the cycle in which the pending
       commit is taken
     - Merged with the commit taken, which copies the same shadow
   * - ``JQ_TAIL`` write while a fetch is in progress
     - The fetch completes; the new tail is used from the next cycle
   * - ``CQ_HEAD`` write and an admission in one cycle
     - The admission uses the old head; the new one is used from the next
       cycle
   * - ``CTRL.DRAIN`` set while a descriptor fetch is in flight
     - The fetch completes and its job is admitted and run, unless the fetch
       gets an error response or the descriptor needs more records than the
       completion ring holds, when the job ring halts at it (see errors); no
       further fetch starts
   * - Retry-table commit while pages are in recovery
     - Takes effect between two operations of the sequencer's table unit, at
       most 80 cycles after its write; every read keeps the full set that its
       table operation gave it, and a tried set, a valley base, a soft centre
       or a repeat takes the full set of its earlier read; tracking entries
       naming a retry entry are invalidated by a sweep
   * - ``RETRY_LO`` or ``RETRY_HI`` write while a retry commit is pending
     - Waits with ``PREADY`` low until the commit has taken effect and goes
       into the next commit
   * - LLR-table commit during a soft decode
     - A conversion uses the tables committed up to the cycle in which it
       starts (see LLR conversion); later commits take effect at the next
       conversion
   * - ``SOFT_DELTA`` or ``PAGE_LEVELS`` write during a soft sequence
     - The sequence keeps the values it latched when it started
   * - ``RR_SPLIT`` or ``PAGE_LEVELS`` write during a recovery step
     - The tracking step, the retry walk and valley search keep the values
       of the cycle in which the response to the page's latest read before
       the step was accepted; a write whose access phase ends in that cycle
       or earlier takes effect for the step (see recovery)
   * - ``SCRATCH`` write during a soft decode
     - The spill and the read-back of that decode use the address latched
       when its conversion started
   * - Retry-table commit or ``RLT_FLUSH`` while a recovery read is in
       flight
     - The read's success updates no tracking entry when its code names a
       retry entry and the commit follows the read, or its die was flushed
       after the read was sent; a repeat counts as the read it repeats
   * - ``BF_THR`` write during a decode
     - Takes effect at the next threshold selection made two or more cycles
       after the write's access phase
   * - ``ERASE_THR`` write during a codeword
     - Sampled at the codeword's last beat
   * - Events of two pages in recovery in one cycle
     - Both are served within the service bound of the recovery section;
       their order is free
   * - Tracking lookup, update, flush, aging sweep and commit sweep on one
       entry
     - As in the tracking cache section
   * - Two codewords of different jobs finishing in one cycle
     - The order of their record writes is free; ``CQ_TAIL`` order is fixed
       by the reservation
   * - Write to a ring base or size while enabled or busy
     - Ignored
