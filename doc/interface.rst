Interface specification
=======================

Junagadh-IMC presents 128 GB of host address space as 2^27 granules of 1 KB and stores each granule LZ4-compressed in up to four 256-byte sectors of a 64 GB DRAM. The block has one clock (``clk_i``) and one active-low asynchronous reset (``rst_ni``). The host side is an AXI4 slave, the DRAM side has one AXI4 master per DDR5 channel, and software reaches the registers through APB3. This page gives everything that is visible at those ports.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - function
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``s_aw*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``, ``size``, ``burst``
     - in/out
     - 1, 1, 8, 37, 8, 3, 2
     - host write address
   * - ``s_w*``: ``valid``, ``ready``, ``data``, ``strb``, ``last``
     - in/out
     - 1, 1, 512, 64, 1
     - host write data
   * - ``s_b*``: ``valid``, ``ready``, ``id``, ``resp``
     - out/in
     - 1, 1, 8, 2
     - host write response
   * - ``s_ar*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``, ``size``, ``burst``
     - in/out
     - 1, 1, 8, 37, 8, 3, 2
     - host read address
   * - ``s_r*``: ``valid``, ``ready``, ``id``, ``data``, ``resp``, ``last``
     - out/in
     - 1, 1, 8, 512, 2, 1
     - host read data
   * - ``m_aw*``, ``m_w*``, ``m_b*``, ``m_ar*``, ``m_r*``
     - out/in
     - as the host side, id 6, addr 35 (36 with one channel), one element per channel
     - DRAM AXI4 masters, element c is channel c
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``
     - in
     - 1, 1, 1, 12, 32
     - APB3 request
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB3 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled ``IRQ_STATUS`` bit is set

The AXI4 signals for lock, cache, protection, QoS, region and user are not present. A master that drives them may leave them unconnected, because the block treats every request as normal, non-secure and unordered with respect to those attributes.

Host port
---------

Every host request is one beat of 64 bytes: ``len`` must be 0 and ``size`` must be 6. The burst type is ignored. Address bits 36 to 10 select the granule, bits 9 to 6 the line within it, and bits 5 to 0 are ignored. A write may carry any strobe pattern, and only the strobed bytes change.

.. list-table:: Host responses
   :header-rows: 1
   :widths: 45 15 40

   * - case
     - response
     - data
   * - normal read or write
     - OKAY
     - line contents
   * - ``len`` other than 0 or ``size`` other than 6
     - SLVERR
     - zero, ``len`` + 1 beats for a read, one B after ``len`` + 1 W beats for a write
   * - ``CTRL.ENABLE`` is 0
     - SLVERR
     - zero, no state is touched
   * - read of a poisoned granule
     - SLVERR
     - zero
   * - read whose fill failed (DRAM error on the gather or the table line, malformed stored block)
     - SLVERR
     - zero
   * - partial-strobe write whose fill failed
     - SLVERR
     - the write is not merged
   * - partial-strobe write to a line that is not valid in a poisoned buffer entry
     - SLVERR
     - the write is not merged, and no error is recorded, because the poison was recorded when it was set

A fill that fails under a buffer entry with host-written lines leaves those lines in place: the entry stays dirty with exactly the lines written, the reads that waited on the fill return SLVERR, a partial-strobe write that waited on it is not merged, and a later read of another line, a partial-strobe write or the write-back fills the entry again. Only after four failed fills of one entry in a row (a successful fill or the drop of the entry restarts the count) is the entry poisoned, so that a persistent DRAM error or a corrupt stored block cannot hold a dirty entry for ever. A poisoned entry still answers its host-written lines while it stays in the buffer. Its write-back stores the granule with the poison bit, and every later read of the granule returns SLVERR. A failed fill records its own code (1, 2 or 5), and code 3 is recorded only when a fill finds its granule poisoned.

DECERR is never returned. Up to 64 reads and 32 writes may be outstanding. R beats of one ID are returned in AR order, and R beats of different IDs in any order. B responses are returned in AW order for all IDs.

Ordering on one line
~~~~~~~~~~~~~~~~~~~~

Requests are ordered by the cycle of their address handshake. A read returns the data of every write to its line whose AW handshake came before its AR handshake, and of no later write. When an AR and an AW are accepted in the same cycle, the read is ordered first and does not see that write. W data may arrive after the AW, and the read still waits for it if its AW came first. Writes to one line take effect in AW order, so the last write wins byte by byte. These rules hold across granule buffer, compressed cache and DRAM, through every fill, write-back, eviction and recompression.

Maintenance beside host traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - command
     - outcome for host requests
   * - FLUSH
     - Host traffic continues. Every write whose B was sent before the ``CMD`` write is in DRAM when ``STATUS.MNT_BUSY`` falls, except in a granule on which the command gave up (code 8). Later writes may or may not be.
   * - INVALIDATE
     - New requests are held (``s_awready`` and ``s_arready`` low) from the cycle after the ``CMD`` write's access phase until the command ends. A request accepted in the access-phase cycle is outstanding. Outstanding requests complete first. Once a write waits for sectors, the drain no longer waits for unanswered writes, for reads that wait on an unanswered write, or for reads ordered behind those on their ID. These stay queued and complete after the command, in their order. The buffer holds one write on sectors, and every later write that needs a lookup waits behind it in AW order, so a write about to be answered cannot be told from one that waits on the held write, and waiting for either could hang the command. Then every dirty copy is written to DRAM, and every on-chip copy is dropped. Data is preserved. When the command gives up on a tag (code 8), the compressed cache is kept whole, so that tag stays on chip beside the clean ones.
   * - ZERO
     - Each granule of the range ``RANGE_BASE`` to ``RANGE_BASE + RANGE_COUNT - 1`` reads as zero afterwards, its sectors are returned and its poison is cleared. Host traffic continues. A write to the range whose B was sent before the ``CMD`` write is zeroed. A write whose AW is accepted after ``STATUS.MNT_BUSY`` fell is kept. For a write in between, the whole write is either zeroed or kept. A read of the range during the command returns, per line, either the old contents or zero. The zero takes effect at one point among the line's requests, except that reads of the line outstanding together on different IDs, with no write of the line between their ARs, may fall on either side of it in any order. Reads of one ID fall in AR order, and a read accepted after another read of the line has returned zero does not return the old contents. A write that waits for sectors never holds up a ZERO, even of its own granule. A write still waiting for sectors when the command reaches its granule is ordered after it, and one granted its claim earlier is a write in between. When the granule's table entry cannot be read (four failed reads), the command gives up on that granule and goes on: its table entry and sectors stay as they were, its on-chip copies are dropped, so it reads as the contents its table entry names, code 7 is recorded and the command ends with ``STATUS.MNT_ERR`` set.
   * - FORMAT
     - New requests are held and drained as for INVALIDATE, and a write that the drain leaves queued takes effect after the command. Every on-chip copy of granule data is dropped without write-back, table-cache lines with dirty entries are kept and written back later, the sector allocator is reset to the data region, claims are cleared, and the table entries of the range are written as ZERO without being read. The range is rounded out to whole table lines of four granules. FORMAT is for initialization: sectors held by granules outside the range become free, so the range must cover every granule in use.

Reset and enable
~~~~~~~~~~~~~~~~

``rst_ni`` is asserted together with the reset of the host interconnect and of both DRAM channels (the AXI4 ARESETn of each side), and transfers in flight on either side are dropped. While ``rst_ni`` is low, no port accepts a transfer: every ready and valid output of the block is low. The first cycle after reset is the cycle that ends with the first rising edge of ``clk_i`` at which ``rst_ni`` is high. Reset loses every on-chip copy, dirty data included, and all register state. After reset ``CTRL.ENABLE`` is 0 and every host request completes with SLVERR and zero data, in the first cycle after reset as in any later one. Software programs ``STT_BASE``, ``DATA_FIRST`` and ``DATA_LAST``, runs FORMAT over the granules it will use, and then sets ``CTRL.ENABLE``. Clearing ``CTRL.ENABLE`` does not affect requests already accepted.

DRAM port
---------

The DRAM side has one AXI4 master for each DDR5 channel, and the shipped build has two. Every ``m_*`` signal is an array with one element per channel, ``[DramChannels-1:0]`` for 1-bit signals and ``[DramChannels-1:0][W-1:0]`` for the others, and element c belongs to channel c.

Each channel carries INCR bursts of 1 to 4 beats of 64 bytes, all inside one 256-byte sector, with up to 32 reads and 16 writes outstanding. IDs, burst rules and limits are the same on both channels. Any ID may return out of order against another. Only compressed data moves: a granule of LZ4 length L moves ``ceil(L/64)`` beats, a RAW granule 16, and a ZERO or TRIVIAL granule none, summed over both channels.

Address map
~~~~~~~~~~~

DRAM addresses are global 36-bit addresses of the 64 GB space everywhere except at the ports. The table base, the data region, sector pointers, free-list words, ``FREE_HEAD``, ``BUMP`` and ``ERR_ADDR`` all hold global addresses. A global address ``a[35:0]`` is placed in channel

``c = a[8] ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33]``

at the 35-bit channel-local address ``l = {a[35:9], a[7:0]}``, which the port carries. The map is one to one, and the global address is recovered as ``a[35:9] = l[34:8]``, ``a[7:0] = l[7:0]`` and ``a[8] = c ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33]``. Every 256-byte sector lies wholly in one channel, so every burst goes to exactly one channel, and the two sectors of each aligned pair lie in different channels.

Ordering
~~~~~~~~

No address lies in both channels, so all bursts to one sector use the channel of that sector. On that channel, a read of a sector is not issued while a write to it is outstanding, and a write is not issued while a read of it is outstanding. A burst is outstanding from its AR or AW handshake until its last R beat or its B. Reads and writes of one sector therefore take effect in issue order. Nothing is ordered between the channels: each channel may accept, stall and answer independently of the other, R beats of both channels may arrive in the same cycle, and host-visible results do not depend on the relative timing of the two channels.

Errors
~~~~~~

Every error response belongs to one burst and therefore to one channel, and it has the same effect on either channel. A read response of SLVERR or DECERR fails the fill that asked for it, and when a gather is split over both channels, an error on any of its bursts fails that fill only. An error on a write response is recorded in ``ERR_STATUS`` with the global address, and the data that the write carried stays dirty on chip, also when a younger write on the other channel is answered first. A table line whose write fails stays in the table cache and is written again by the next eviction or FLUSH. After three failed writes of a table line in a row, the table entries that those writes carried are poisoned: code 4 is recorded again with the DRAM address of the line, a later read of such a granule that is held neither in the granule buffer nor in the compressed cache returns SLVERR with zero data, and the next successful write of the line stores the entry with the poison bit set. A table update that waits for a table line whose read fails twice is kept on chip in the same way and poisoned, with code 5 and the DRAM address of the line. FLUSH reads such a line again and writes the poisoned update beside the entries that DRAM holds, once the line can be read. FORMAT replaces the table lines of its range with zero entries, in the table cache and in the slots. When the four lines of a table-cache set all hold updates that DRAM refuses, another line of that set is held in one spare table line on chip. Once the spare line holds refused updates too, requests to the other lines of such sets are served from the line read without caching it, and an update to such a line is written to DRAM with its line at once. Until a write of that line succeeds, its updated entries are also held in one of two refused-line slots on chip, which answer every later read of those entries.

No table-region error makes a request wait without bound, and no read returns an older table entry with OKAY. The table below gives, for each error, what is recorded and what later reads return. A read here is a read of a granule held neither in the granule buffer nor in the compressed cache, which needs the granule's table entry. A poisoned entry reads as SLVERR with zero data, and the read records code 3 with the host address of the granule, as a read of any poisoned granule does, because the poison bit does not tell where it was set. No table-region code is recorded again for it. It stays poisoned until the granule is written again, and the next successful write of its line stores it with the poison bit set.

.. list-table:: Table-region errors
   :header-rows: 1
   :widths: 30 22 48

   * - DRAM error
     - recorded
     - later reads
   * - first failed read of a table line
     - nothing
     - The line is read again, and the requests to it wait.
   * - second failed read of the same line
     - code 5, DRAM address of the line
     - Every read that waited for the line returns SLVERR, except a read of an entry that a slot holds, which returns that entry. Every update that waited for the line is kept on chip and poisoned. A later read of another granule of the line reads the line again.
   * - failed write of a table line, first or second in a row
     - code 4, DRAM address of the line
     - The updated data. The line is written again by the next eviction or FLUSH.
   * - third failed write of a table line in a row
     - code 4, DRAM address of the line
     - The entries that the write carried are poisoned.
   * - failed write of a line served without caching
     - code 4, DRAM address of the line
     - The entries that the write carried are poisoned and stay in their slot. FLUSH writes the slot's entries again, and a successful write frees the slot.
   * - update of a line served without caching, while both slots hold other lines with poisoned entries and no write in flight
     - code 9, DRAM address of the line
     - Every read returns SLVERR until a FORMAT with a non-empty range ends. Updates are still written to DRAM.

An update of a line served without caching waits while no slot is free and a slot still has a write in flight. Dirty table lines and slots, those that FLUSH could not write included, stay on chip through INVALIDATE and FORMAT.

A dirty tag is written to DRAM only after its table entry has been read, because that entry names the sectors to reuse and to free. When the table line cannot be read (its second read in a row fails, which records code 5), the write of the tag is abandoned with nothing allocated. FLUSH may try the tag again, and once the line still cannot be read it gives up on the tag as it does after repeated write errors. Code 8 is recorded with the host address of the granule, and the command ends with ``STATUS.MNT_ERR`` set. The tag stays dirty on chip and keeps its data, so reads of the granule return that data. INVALIDATE keeps such a tag, and a later FLUSH writes it once the line can be read. Table-region errors lead to code 8 in no other way. A code 8 for a table error therefore names a granule whose table line failed a second read in a row during that command, unless code 9 was recorded before.

One-channel build
~~~~~~~~~~~~~~~~~

A build with ``DramChannels`` of 1 has a single master, which carries the 36-bit global address unchanged. Every other rule of this section holds for that master, ``STAT_DRAM_RD_BEATS`` and ``STAT_DRAM_WR_BEATS`` count its beats, and ``STAT_DRAM1_RD_BEATS`` and ``STAT_DRAM1_WR_BEATS`` read as zero.

Storage formats
---------------

Host address and DRAM address:

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - host address
     - 37 bits, granule ``g = addr[36:10]``, line ``addr[9:6]``
   * - DRAM address
     - 36 bits, global (see the address map of the DRAM port), sector ``s = addr[35:8]``
   * - table region
     - 2^27 entries of 16 bytes (2 GB) at ``STT_BASE`` * 2^31, entry ``g`` at ``STT_BASE * 2^31 + 16 * g``
   * - data region
     - sectors ``DATA_FIRST`` to ``DATA_LAST``, which must not overlap the table region

Table entry, 128 bits little-endian:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 111:0
     - four 28-bit sector pointers (pointer i at ``28*i+27:28*i``), or the 14-byte LZ4 block of a trivial granule, byte 0 in bits 7:0
   * - 122:112
     - length in bytes: the LZ4 block length, 1024 for RAW, 0 for ZERO. A RAW entry is read as its four whole sectors, and its length field is not checked.
   * - 124:123
     - format: 0 ZERO, 1 TRIVIAL, 2 LZ4, 3 RAW
   * - 125
     - poison
   * - 127:126
     - reserved, written as zero

An all-zero entry is a ZERO granule. An LZ4 granule of length L occupies sectors ``ptr[0]`` to ``ptr[ceil(L/256)-1]``, and its block byte k is at byte ``k % 256`` of sector ``ptr[k/256]``. Bytes past L in the last sector are undefined. A RAW granule occupies four sectors in the same way. The read path accepts any LZ4 block of 1 to 1,024 bytes that decodes to exactly 1,024 bytes and follows LZ4's end-of-block rules (the last 5 bytes are literals and the last match starts at least 12 bytes before the end). The block writes LZ4 only up to 768 bytes and RAW above that.

A granule is TRIVIAL when bytes 0 to 1018 are equal (fill byte ``b``) and not all 1,024 bytes are zero. Its entry holds the 14-byte block ``1F b 01 00 FF FF FF EA 50 t0 t1 t2 t3 t4``, where ``t0`` to ``t4`` are bytes 1019 to 1023. The lz4 library decodes it directly.

A free-list sector holds 64 words of 32 bits, little-endian. Word 0 links to the next list sector, and words 1 to 63 each name a free sector. In every word, bit 31 is a valid bit and bits 27 to 0 the sector. A list sector with word 0 invalid is the bottom of the stack. The list sector itself is free. Invalid words in 1 to 63 name nothing.

After FLUSH with no host traffic, the DRAM image accounts for every data-region sector exactly once: it belongs to one granule (its table entry points to it), or it is a list sector or listed in one on the chain from ``FREE_HEAD``, or it lies in the untouched range from ``BUMP`` to ``DATA_LAST``. ``FREE_COUNT`` equals the number of free sectors counted that way. This holds after failed reads (code 6) and refused writes (code 4) of free-list sectors as well, which the block repeats until DRAM answers.

A sector outside the data region that a granule placed by software names stays with that granule when the block rewrites it, as far as the new block needs it, like any other sector of the granule. A sector that the rewritten block does not need, or that a zeroed granule named, joins the free list and is counted as free from then on.

Registers
---------

Registers are 32 bits wide at the byte offsets below. Reserved bits read as zero and ignore writes. An access to an unmapped offset, or a write to ``CMD`` while a command runs, completes with PSLVERR, and a read then returns zero. Every access completes in one cycle after the setup phase (``pready_o`` is high in the access phase). A write to a W1C register clears the bits written as 1, except that an ``IRQ_STATUS`` bit whose event is raised in the cycle of the write stays set.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A47_0001
     - block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE: accept host requests. A write of ENABLE applies to requests whose address handshake comes in the cycle after the write's access phase or later, and a request accepted in the access-phase cycle may see either value. [1] CG_FORCE: keep every engine clock running.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] MNT_BUSY: a command runs. [1] IDLE: no host request outstanding and no background work, with nothing queued or outstanding on either DRAM channel. IDLE rises once the table cache has cleared its rows after reset, one cycle per table-cache set (about 520 cycles in the shipped build). [2] MNT_ERR: the last command ended with an error.
   * - 0x00C
     - ``CMD``
     - RW
     - 0
     - [2:0] OP: 1 FLUSH, 2 INVALIDATE, 3 ZERO, 4 FORMAT. A write starts the command. Reads return the running command, or 0.
   * - 0x010
     - ``RANGE_BASE``
     - RW
     - 0
     - [26:0] first granule of ZERO and FORMAT
   * - 0x014
     - ``RANGE_COUNT``
     - RW
     - 0
     - [27:0] number of granules, 0 does nothing
   * - 0x018
     - ``STT_BASE``
     - RW
     - 0
     - [4:0] DRAM address bits 35:31 of the table region
   * - 0x01C
     - ``DATA_FIRST``
     - RW
     - 0
     - [27:0] first sector of the data region
   * - 0x020
     - ``DATA_LAST``
     - RW
     - 0
     - [27:0] last sector of the data region
   * - 0x024
     - ``WM_LOW``
     - RW
     - 0
     - [27:0] low watermark in sectors
   * - 0x028
     - ``WM_CRIT``
     - RW
     - 0
     - [27:0] critical watermark in sectors
   * - 0x02C
     - ``GEN_PERIOD``
     - RW
     - 1024
     - [15:0] tag lookups between replacement sweeps, 0 counts as 65,536
   * - 0x030
     - ``SBA_LOW``
     - RW
     - 64
     - [12:0] free sub-blocks below which clean victims are dropped, while requests reach the compressed cache and for 16 cycles after the last one. Any value may be written, the sub-block count and above included
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] LOW: ``AVAILABLE < WM_LOW`` became true. [1] CRIT: a write started to wait for its claim (``AVAILABLE <= WM_CRIT`` or ``AVAILABLE < 4``). It is set once when the write starts to wait and not again while that write keeps waiting, so a W1C write leaves it clear until the next write starts to wait. [2] ERR: an error was recorded. [3] MNT_DONE: a command ended.
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x048
     - ``ERR_STATUS``
     - W1C
     - 0
     - [3:0] CODE of the first error since cleared. [31] MORE: further errors came after it. Writing any value with bit 31 or any CODE bit set clears the register.
   * - 0x04C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address bits 31:0 of the first error
   * - 0x050
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [4:0] address bits 36:32 of the first error
   * - 0x060
     - ``FREE_COUNT``
     - RO
     - 0
     - free sectors
   * - 0x064
     - ``CLAIMED``
     - RO
     - 0
     - sectors reserved by claims, 4 for each dirty copy on chip
   * - 0x068
     - ``AVAILABLE``
     - RO
     - 0
     - ``FREE_COUNT - CLAIMED``
   * - 0x06C
     - ``DIRTY_ENTRIES``
     - RO
     - 0
     - dirty granule buffer entries
   * - 0x070
     - ``CLK_STATUS``
     - RO
     - 0
     - [3:0] decoder clock enables, [5:4] encoder clock enables, [6] replacement engine clock enable
   * - 0x074
     - ``FREE_HEAD``
     - RO
     - 0
     - [31] valid, [27:0] top list sector of the DRAM free-list stack
   * - 0x078
     - ``BUMP``
     - RO
     - 0
     - [27:0] first untouched sector of the data region
   * - 0x080
     - ``STAT_HOST_READS``
     - RO
     - 0
     - read address handshakes, refused requests included
   * - 0x084
     - ``STAT_HOST_WRITES``
     - RO
     - 0
     - write address handshakes, refused requests included
   * - 0x088
     - ``STAT_GBUF_HITS``
     - RO
     - 0
     - reads and writes that find their granule in the buffer (the first write to an absent granule is a miss)
   * - 0x08C
     - ``STAT_TAG_HITS``
     - RO
     - 0
     - fills that hit the compressed cache
   * - 0x090
     - ``STAT_TAG_MISSES``
     - RO
     - 0
     - fills that missed the compressed cache
   * - 0x094
     - ``STAT_STT_MISSES``
     - RO
     - 0
     - table-cache line misses
   * - 0x098
     - ``STAT_DRAM_RD_BEATS``
     - RO
     - 0
     - DRAM read beats of both channels, up to two per cycle
   * - 0x09C
     - ``STAT_DRAM_WR_BEATS``
     - RO
     - 0
     - DRAM write beats of both channels, up to two per cycle
   * - 0x0A0
     - ``STAT_WRITEBACKS``
     - RO
     - 0
     - buffer write-backs
   * - 0x0A4
     - ``STAT_EVICTIONS``
     - RO
     - 0
     - dirty tags written to DRAM, by eviction and by FLUSH
   * - 0x0A8
     - ``STAT_DRAM1_RD_BEATS``
     - RO
     - 0
     - DRAM read beats of channel 1
   * - 0x0AC
     - ``STAT_DRAM1_WR_BEATS``
     - RO
     - 0
     - DRAM write beats of channel 1
   * - 0x0FC
     - ``STAT_CLEAR``
     - WO
     - 0
     - writing 1 to bit 0 clears every ``STAT_*`` counter. Reads return zero without PSLVERR.

Statistics counters are 32 bits and wrap. The beats of channel 0 are the total less the channel 1 count.

Error codes in ``ERR_STATUS.CODE``, with the address that ``ERR_ADDR`` then holds:

.. list-table::
   :header-rows: 1

   * - code
     - event
     - address
   * - 1
     - DRAM error on a gather
     - host address of the granule
   * - 2
     - malformed stored block
     - host address of the granule
   * - 3
     - read of a poisoned granule
     - host address of the granule
   * - 4
     - DRAM error on a write
     - DRAM address
   * - 5
     - DRAM error on a table line read
     - DRAM address
   * - 6
     - DRAM error on a free-list sector read
     - DRAM address
   * - 7
     - ZERO could not read the granule's table entry, and the granule was not zeroed
     - host address of the granule
   * - 8
     - FLUSH or INVALIDATE gave up on a tag after repeated DRAM write errors, or because its table line could not be read
     - host address of the granule
   * - 9
     - table update that no slot could keep, every read that needs a table entry fails until FORMAT
     - DRAM address

Sectors and watermarks
~~~~~~~~~~~~~~~~~~~~~~

Every dirty copy on chip holds a claim of 4 sectors, so ``CLAIMED`` is 4 times the number of dirty buffer entries and dirty cache tags. A write that makes a clean or absent granule dirty needs a claim. The claim is granted when ``AVAILABLE > WM_CRIT`` and ``AVAILABLE >= 4``, so every claim is backed by free sectors, and otherwise the write waits. Writes to granules that are already dirty continue. Reads and maintenance never wait on sectors. While a write waits, the block writes dirty copies to DRAM, oldest first, until the claim fits or nothing is dirty. ``IRQ_STATUS.CRIT`` is set when a write starts to wait, and ``IRQ_STATUS.LOW`` when ``AVAILABLE < WM_LOW`` becomes true, whether ``AVAILABLE`` fell or ``WM_LOW`` was raised.

Power
-----

Engine clocks (four decoders, two encoders, the replacement engine) and SRAM chip enables are active only while work is pending. Within 64 cycles of the last host response, with no maintenance command running, every engine clock enable in ``CLK_STATUS`` is 0 and no SRAM is enabled. The rule is the same with one or two DRAM channels. For this reason a write for which the granule buffer must first write another granule back (to stay within 24 dirty entries, to obtain sectors or to find a free entry) is answered only once that write-back has been compressed and stored in the compressed cache. Its B, and the B of every later write, are delayed by that time. In the same way a read that finds every buffer entry dirty or filling, and so makes the buffer write a dirty granule back, is answered only once that write-back has been stored, even when another entry becomes free first. Its R beat, and those of the reads that reach the granule buffer after it, are delayed by that time. Likewise a fill or an insert that must wait for the compressed cache to evict dirty granules completes only once those evictions have been written to DRAM and their table entries updated, so the read or write that waits on it is answered after them. A read of a ZERO or TRIVIAL granule moves no DRAM data and starts no decoder. Its only possible DRAM access is the table line on a table-cache miss.
