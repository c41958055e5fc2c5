jg_mem: DRAM master
===================

Design
------

jg_mem is the AXI4 master of the DRAM port. It carries four traffic classes,
each with its own queue and its own AXI ID, so responses of one class are in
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

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``jg_mem``
     - candidate bursts of each class, write error reports and status
   * - ``jg_mem_client``
     - request queue, write-data buffer, read-data buffer and reservations of
       one client (table lines or list sectors), instantiated twice
   * - ``jg_mem_rd``
     - AR arbitration and skid buffer, R routing, outstanding read count
   * - ``jg_mem_wr``
     - AW arbitration and skid buffer, W ordering, B routing, outstanding write
       count
   * - ``jg_mem_hazard``
     - the six burst trackers and the sector compare between directions
   * - ``jg_mem_track``
     - one tracker of bursts in flight
   * - ``jg_mem_gather``, ``jg_mem_scatter``
     - gather and scatter engines

The class IDs and the burst type are in ``jg_mem_pkg``.

Every output to another unit comes from a flop. Gather and scatter jobs enter
through a ``jg_skid``. The client queues and buffers are FIFOs whose flags and
head are registers. Sub-block reads and writes leave from request registers,
and the write responses of the table and list clients, ``busy_o`` and
``stat_o`` are registered, one cycle after the B handshake or the event.

Issue
-----

Each class offers one burst at a time. The table and list classes offer the head
of their request queue. A write is offered only when all its write beats are
already buffered in the unit, so W never waits for a client. AR and AW each pick
a class round robin among those that pass their checks, and the picked burst is
registered into a skid buffer that drives the channel. The sector of the next
gather and scatter burst is kept in a register beside the split pointers, so the
hazard compare starts from flops. A read is issued only when
its class has reserved buffer space for every beat, so R is always accepted
(``m_rready_o`` is high from the first cycle after reset), and likewise for B.
At most ``Cfg.DramRdMax`` (32) reads and ``Cfg.DramWrMax`` (16) writes are
outstanding.

Sector hazards
--------------

Every burst is entered in its class tracker when it is issued and leaves it with
its last R beat or its B response. A new read is compared with every write in
flight and waits while one targets the same sector. A new write is compared
with every read in flight in the same way. A write also waits while a read
candidate of the same sector is offered, whether or not AR picks it, so AR and
AW never pick the same sector in one cycle. Every pair of read and write
candidates is compared from flops, and the write pick does not depend on the
read pick, which keeps the two arbiters out of one path. Table lines are 64
bytes, so four lines share one sector and can wait on each other.

W beats follow the AW handshakes in order. Each handshake records the class and
length, and the W channel then takes the beats from that class's buffer.

Gather
------

A gather of ``beats`` beats is split into one burst per sector: sector
``sector[k]`` gives beats ``4k`` to ``min(4k + 3, beats - 1)``. Up to four jobs
are accepted. R beats of the gather class land in an eight-beat buffer, reserved
at issue, and pass a write register to the sub-block array through ``sba_gw``:
beat b goes to sub-block ``ptr[b/2]``, half ``b%2``. A beat with SLVERR or
DECERR passes the register without a write and marks its job.
``gather_done_valid_o`` pulses, with ``err`` and the job's tag, one cycle after
the last beat of the job has been handed to the array or dropped. The array
performs the write at its grant, one or more cycles after the handshake.
Gathers complete in acceptance order.

Scatter
-------

Up to two scatter jobs are accepted. The engine reads beat b from sub-block
``ptr[b/2]``, half ``b%2``, through a request register on ``sba_sr`` into an
eight-beat buffer. It loads a read into the register only while the buffer has
room for every read in flight, counted from the load, because the sub-block
array returns data with no backpressure. A burst is offered once
all its beats are buffered. ``scatter_done_valid_o`` pulses, with ``err`` set if
any B response of the job was an error, one cycle after the last B response.

Errors and status
-----------------

The client of a read sees its errors: ``err`` on the table and list beats, and
``err`` in the gather done. Every write error response is reported here as
ErrDramWrite, with the burst address of table and list writes and the sector
address of scatter writes. ``stat_o.dram_rd_beat`` and ``stat_o.dram_wr_beat``
pulse for each R and W beat. ``busy_o`` is high while any queue, buffer or
burst is in use.

Synthesis
---------

The unit is synthesized alone at the slow corner with 750 ps of input and
output delay. The figures below come from the synthesis step of
``make pnr-jg_mem``, which runs the same synthesis as ``make synth
SYN_TOP=jg_mem``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - cells
     - 92,780
   * - registers
     - 25,809
   * - worst setup slack
     - +376 ps

Layout
------

``make pnr-jg_mem`` lays out the unit alone, checks it at both corners and
proves the routed netlist equal to the RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - design area
     - 15,164 um², 44% utilization
   * - hold buffers
     - 2,569
   * - worst setup slack, slow and fast corner
     - +971 ps, +1,317 ps
   * - worst hold slack, slow and fast corner
     - +33 ps, +19 ps
   * - reset recovery and removal
     - +1,216 ps, +133 ps
   * - unrouted nets, router DRC violations
     - 0, 0
   * - equivalence of the routed netlist
     - proved

Verification
------------

The unit testbench drives all four clients against an AXI DRAM model with random
latency, random ready signals and out-of-order responses across IDs (R beats of
different IDs interleave). The model fails the test on any read of a sector with
a write in flight and any write of a sector with a read in flight, and it checks
burst shape, WLAST and the outstanding limits.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - checks
   * - mem_mixed
     - 600 table-line and 80 list-sector requests against a reference memory,
       150 gathers and 100 scatters with every beat checked, all at once
   * - mem_hazards
     - 150 gathers and 150 scatters on the same 64 sectors
   * - mem_errors
     - error responses flag exactly the gathers, scatters and table reads that
       touch a failing beat, and ErrDramWrite is reported
   * - mem_reset_traffic
     - reset during gathers, AXI valid and ready outputs low in reset, then one
       request of each kind
   * - mem_write_loses
     - with AR held, a list read of a sector is queued ahead of a table-line
       write into it, and the write's AW must follow the read's last R beat
       with DRAM holding the written data

The cover points are ``cp_read_waits_on_write`` and ``cp_write_waits_on_read``
in ``jg_mem`` (sector hazard in each direction), ``cp_write_loses_same_sector``
in ``jg_mem_wr`` (a write held back by a read candidate of its sector), and
``cp_gather_error`` and ``cp_gather_beat_dropped`` in ``jg_mem_gather`` (gather
SLVERR and DECERR, test plan point of ``err_gather``).
