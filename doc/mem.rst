jg_mem: DRAM master
===================

Design
------

jg_mem is the AXI4 master of the DRAM ports, one per channel
(``Cfg.DramChannels``, 1 or 2). It carries four traffic classes, each with its
own queue and its own AXI ID, so responses of one class on one channel are in
order and the classes are independent of each other:

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - class
     - ID
     - traffic
   * - table lines
     - 0
     - reads and writes of the table cache, in program order
   * - list sectors
     - 1
     - reads and writes of the sector manager, in program order
   * - gather
     - 2
     - reads into the sub-block array
   * - scatter
     - 3
     - writes from the sub-block array

Every burst is INCR with 64-byte beats (size 6) and 1 to 4 beats, all inside one
256-byte sector. Only ``beats`` beats of a transfer are moved.

Address map
-----------

Every other unit, every register and every error address keeps the global
36-bit DRAM address. jg_mem alone maps a global address ``a[35:0]`` to channel
``c = a[8] ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33]`` at the channel-local
address ``{a[35:9], a[7:0]}`` (35 bits). The map is one to one and every sector
lies wholly in one channel, so every burst goes to exactly one channel, chosen
from the sector number (``sector_chan`` in ``jg_mem_pkg``). With one channel the
address passes unchanged and every burst goes to channel 0.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``jg_mem``
     - candidate bursts of each class per channel, write error reports and
       status
   * - ``jg_mem_client``
     - request queue, write-data buffers, read and write-response reorder
       buffers and reservations of one client (table lines or list sectors),
       instantiated twice
   * - ``jg_mem_chan``
     - one channel: its trackers, read side and write side, instantiated once
       per channel
   * - ``jg_mem_rd``
     - AR arbitration and skid buffer, R routing and beat counts, outstanding
       read count of one channel
   * - ``jg_mem_wr``
     - AW arbitration and skid buffer, W ordering, B routing, outstanding write
       count of one channel
   * - ``jg_mem_hazard``
     - the six burst trackers of one channel and the sector compare between
       directions
   * - ``jg_mem_track``
     - one tracker of bursts in flight
   * - ``jg_mem_gather``, ``jg_mem_scatter``
     - gather and scatter engines

The class IDs, the burst type, the channel hash and the local address are in
``jg_mem_pkg``.

Every output to another unit comes from a flop. Gather and scatter jobs enter
through a ``jg_skid``. The readies of the gather, scatter, table and list ports
are flops gated with ``rst_ni``, so they are low while ``rst_ni`` is low and a
request in the first cycle after reset is taken. The client queues and buffers
are FIFOs or reorder buffers whose flags and head are registers. Sub-block reads
and writes leave from request registers, and the write responses of the table
and list clients, ``err_o``, ``busy_o`` and ``stat_o`` are registered.

Issue
-----

Each channel has its own AR and AW arbiters, skid buffers, trackers and
outstanding counts, and a candidate is offered only to the channel of its
sector. The table and list classes offer the head of their request queue, so
each client issues in request order across both channels. The gather and scatter
engines split each job into one burst per sector; with two channels they steer
every burst into a two-entry queue of its channel and each channel offers the
head of its own queue, and with one channel the splitter offers its burst
directly. A write is offered only when all its write beats are already in the
write buffer of its channel, so W never waits for a client. AR and AW of each
channel pick a class round robin among those that pass their checks, and the
picked burst is registered into the channel's skid buffer. An idle skid buffer
holds its last burst, so an idle channel's flops do not follow the candidates of
the other. The queue heads and the sector of the next split are registers, so
the hazard compare starts from flops. A read is issued only when its class has
reserved buffer space for every beat, so R is always accepted (``m_rready_o`` is
high from the first cycle after reset, except for a full gather buffer). At most
``Cfg.DramRdMax`` (32) reads and ``Cfg.DramWrMax`` (16) writes are outstanding
on each channel.

Sector hazards
--------------

Every burst is entered in its class tracker of its channel when it is issued
and leaves it with its last R beat or its B response. A sector lies in one
channel, so each channel compares only its own bursts and the channels never
compare addresses. A new read is compared with every write in flight on its
channel and waits while one targets the same sector. A new write is compared
with every read in flight in the same way. A write also waits while a read
candidate of the same sector is offered to its channel, whether or not AR picks
it, so AR and AW never pick the same sector in one cycle. Every pair of read
and write candidates is compared from flops, and the write pick does not depend
on the read pick, which keeps the two arbiters out of one path. Table lines are
64 bytes, so four lines share one sector and can wait on each other.

Write data
----------

Write data is queued per channel. The scatter engine places each beat, as it
reads it from the sub-block array, in an eight-beat buffer of the beat's
channel. Each table or list write request queues its channel and length when it
is accepted, and a mover takes the client's write beats in request order into
the write buffer of that channel (two beats per channel for table lines, four
for list sectors). With one channel the client's write buffer is that channel's
buffer. Each AW handshake of a channel records the class and length, and the
channel's W takes the beats from that class's buffer of the same channel, in
the channel's AW order, so no channel ever sends the other's data.

Ordering and completion
-----------------------

The two channels answer independently, and every unit that waits on DRAM sees
its completions in its own request order:

* Table and list clients: each read reserves consecutive slots of its client's
  read reorder buffer at issue (8 beats for table lines, 4 per channel for list
  sectors), and its beats land in those slots; the client receives beats from
  the oldest slot only. Each write reserves a slot of a write-response reorder
  buffer (16 table and 4 list writes with two channels), and ``mb_valid_o``
  pulses in request order. With one channel the read buffers are plain FIFOs and
  the responses pass straight to their register, as the channel answers in
  order.
* Gathers and scatters each complete in acceptance order. A job whose last
  beat or last B response arrives before an older job's waits in its slot, and
  ``gather_done_valid_o`` or ``scatter_done_valid_o`` pulses for the oldest job
  once it is complete. The tag unit matches completions to its jobs by order.

Gather
------

A gather of ``beats`` beats is split into one burst per sector: sector
``sector[k]`` gives beats ``4k`` to ``min(4k + 3, beats - 1)``, on the channel
of that sector. Up to four jobs per channel (8 with two channels) are accepted.
R beats of the gather class land in an eight-beat buffer of their channel, so
beats of both channels are taken in the same cycle; each buffer holds its
channel's ``m_rready_o`` low, from a register, only while it is full. The
buffers take turns at a write register to the sub-block array through
``sba_gw``: beat b goes to sub-block ``ptr[b/2]``, half ``b%2``. A beat with
SLVERR or DECERR passes the register without a write and marks its job only.
``gather_done_valid_o`` pulses, with ``err`` and the job's tag, one cycle after
the last beat of the oldest job has been handed to the array or dropped. The
array performs the write at its grant, one or more cycles after the handshake.

Scatter
-------

Up to two scatter jobs per channel (4 with two channels) are accepted. The
engine reads beat b from sub-block ``ptr[b/2]``, half ``b%2``, through a
request register on ``sba_sr`` into the buffer of the beat's channel. It loads
a read into the register only while that buffer has room for every read in
flight to it, counted from the load, because the sub-block array returns data
with no backpressure; a queue of channel bits steers each returned beat. A
burst enters its channel's queue once all its beats are buffered.
``scatter_done_valid_o`` pulses, with ``err`` set if any B response of that job
was an error, one cycle after the last B response of the oldest job.

Errors and status
-----------------

The client of a read sees its errors: ``err`` on the table and list beats, and
``err`` in the gather done of the failing job only. Every write error response
is reported here as ErrDramWrite, with the global burst address of table and
list writes and the global sector address of scatter writes, and reaches the
job or client that issued the write through its response. With two channels
each channel queues up to two failed responses and the queues take turns at the
report register, so every failed response gives one report; a channel's
``m_bready_o``, a register, drops only while its queue could overflow.
``stat_o.dram_rd_beat[c]`` and ``stat_o.dram_wr_beat[c]`` pulse for each R and W
beat of channel c. ``busy_o`` is high while any queue, buffer or burst of either
channel is in use. The second channel's queues, trackers and skid buffers hold
their values while empty, so they do not toggle when that channel is idle.

Synthesis
---------

The unit is synthesized alone at the slow corner with 750 ps of input and
output delay, by the synthesis step of ``make pnr-jg_mem``, which runs the same
synthesis as ``make synth SYN_TOP=jg_mem``. The figures are of the unit with
two channels.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - registers
     - 49,570
   * - worst setup slack, before repair
     - +216 ps

The cells and the slack by the estimate of the layout are given in the
implementation document (Repaired RTL). Before repair and in the layout
estimate alike, the worst path runs from the head of the table-cache client's
request queue (``u_stt.u_req.head_q``) into the valid flags of the scatter
tracker of channel 0.

Layout
------

``make pnr-jg_mem`` lays out the unit alone, checks it at both corners and
proves the routed netlist equal to the RTL. The layout figures of the unit are
in the implementation document (Repaired RTL). That layout (at ``4b50ea0``)
also has the following figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - design area
     - 29,772 um², 43% utilization
   * - hold buffers
     - 1,499

Verification
------------

The unit testbench drives all four clients against an AXI DRAM model of each
channel with random latency, random ready signals and out-of-order responses
across IDs (R beats of different IDs interleave). The model keeps one global
image behind both ports through the inverse map, and fails the test on any
burst on the wrong channel, any read of a sector with a write in flight and any
write of a sector with a read in flight, and it checks burst shape, WLAST and
the outstanding limits of each channel.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - checks
   * - tb_mem
     - mixed traffic of all four clients against a reference memory, gathers
       and scatters on shared sectors, error responses flagging exactly the
       jobs and reads that touch a failing beat with one ErrDramWrite per failed
       response, and reset during traffic
   * - mem_channels
     - mixed traffic on both channels with write data and readies held at
       random
   * - mem_done_order
     - gathers and scatters on different channels, the younger answered first,
       with and without errors: completions in acceptance order, each with its
       own error
   * - mem_client_order
     - table and list reads and writes answered out of order across the
       channels reach the clients in request order
   * - mem_split_error
     - an error on one burst of a gather split across both channels fails that
       gather only
   * - mem_reset_traffic
     - reset during gathers, every AXI and client valid and ready output low in
       each cycle of reset, every client ready high in the first cycle after
       it, and one request of each kind offered in that cycle and completed
   * - mem_write_loses
     - with AR held, a list read of a sector is queued ahead of a table-line
       write into it, and the write's AW must follow the read's last R beat
       with DRAM holding the written data

Assertions at the end of the modules check that every burst goes to its
sector's channel (``a_ar_chan``, ``a_aw_chan``, ``a_rd_push_chan`` and
``a_wr_push_chan``, and ``a_burst_chan`` on the engine queues), the outstanding
limits of each channel (``a_rd_limit``, ``a_wr_limit``), that no read and write
of one sector are in flight together on a channel (``a_no_rd_wr_overlap``,
``a_no_wr_over_rd``, ``a_no_same_cycle_pair``), and that gathers and scatters
complete in acceptance order (``a_done_in_order``). The testbench asserts at
every clock edge that every valid and ready output is low while ``rst_ni`` is
low (``a_quiet_in_reset``).

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 20 50

   * - cover point
     - module
     - event
   * - ``cp_read_waits_on_write``, ``cp_write_waits_on_read``
     - ``jg_mem_chan``
     - sector hazard in each direction
   * - ``cp_write_loses_same_sector``
     - ``jg_mem_wr``
     - a write held back by a read candidate of its sector
   * - ``cp_gather_error``, ``cp_gather_beat_dropped``
     - ``jg_mem_gather``
     - gather SLVERR and DECERR, test plan point of ``err_gather``
   * - ``cp_r_both_channels``
     - ``jg_mem``
     - R beats on both channels in one cycle
   * - ``cp_ar_both_channels``
     - ``jg_mem``
     - AR handshakes on both channels in one cycle
   * - ``cp_werr_both_channels``
     - ``jg_mem``
     - failed write responses on both channels in one cycle
   * - ``cp_gather_split_channels``
     - ``jg_mem_gather``
     - a gather whose bursts go to both channels
   * - ``cp_gather_done_held``
     - ``jg_mem_gather``
     - a gather's last beat passes while an older gather is incomplete
   * - ``cp_scatter_done_held``
     - ``jg_mem_scatter``
     - a scatter's last B response arrives while an older scatter is
       incomplete
   * - ``cp_client_rsp_reordered``
     - ``jg_mem_client``
     - a younger table or list read beat or write response arrives before an
       older one
