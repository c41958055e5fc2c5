Decompression unit
==================

``jg_dcmp`` holds ``Cfg.NumDcmp`` LZ4 decoders (four in the shipped build). Each engine reads the stored block of a decode job from the sub-block array into its input buffer, and writes the 16 lines of the granule to the granule buffer in order, line 0 first. A job of format RAW is copied line by line without parsing. An engine holds two jobs at once. The newer one is loaded and parsed while the older one is copied, so the copy stage runs from one granule into the next without a gap. The engines share one sub-block read port, one line port and one done port. Dispatch works for any engine count from 1 up.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - port
     - dir
     - function
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - decode job (``jg_dcmp_job_t``). Ready is high while an engine can take a job, and low in reset and in the first cycle after it.
   * - ``sba_rd_valid_o``, ``sba_rd_ready_i``, ``sba_rd_addr_o``
     - out
     - 64-B read of sub-block ``ptr``, upper half when ``half`` is set
   * - ``sba_rd_rsp_valid_i``, ``sba_rd_rsp_data_i``
     - in
     - read data in request order, no backpressure
   * - ``line_valid_o``, ``line_ready_i``, ``line_o``
     - out
     - decoded line (``jg_line_wr_t``) for the job's buffer entry, lines of one job in order
   * - ``done_valid_o``, ``done_ready_i``, ``done_o``
     - out
     - job completion with ``err``, sent after the job's last line has been accepted
   * - ``accept_valid_o[e]``, ``accept_entry_o[e]``
     - out
     - the block of engine ``e``'s job for buffer entry ``accept_entry_o[e]`` is accepted (see Block accept), one cycle per job, no backpressure
   * - ``cg_force_i``
     - in
     - enables every engine clock
   * - ``clk_en_o``
     - out
     - clock enable of each engine

Jobs and clocks
---------------

A job goes to the lowest-numbered empty engine. When none is empty, it goes to the engine that took its last job longest ago among those that can take a second job. An engine can take a second job when the one it holds has issued all its reads and has found no error so far, and, for LZ4, when its copy has passed word 16 of 64. The new job then goes to the other bank of the input buffer and is read and parsed while the older one is copied. Every engine copies at 16 B per cycle, so the engine that started longest ago is the first to finish, and a job placed behind it starts its copy soonest. The choice depends on no wait count or threshold tuned to a workload. The start order is kept in a matrix of ``NumDcmp`` by ``NumDcmp`` flops. A job taken behind one that fails afterwards waits until that job has ended. The engine is busy from the first job's start until the done of its last job is taken.

Every output that leaves the unit comes from a flop. The engines' acceptance is registered, so ``job_ready_o`` and the choice of engine are one cycle behind it, which costs nothing when jobs queue because acceptance only changes through a start. Lines and completions leave through register slices, and ``clk_en_o`` is registered.

Each engine runs on its own gated clock (``jg_clk_gate``), enabled while it is busy, in the cycle a job is handed to it, and while ``cg_force_i`` is high. The clock is also enabled while ``rst_ni`` is low and in the first cycle after reset, so that a check sampled on the engine clock that spans a reset is closed by an edge in reset. ``clk_en_o`` shows these enables one cycle later.

At the start of a job the engine checks the length. An LZ4 job needs a length of 1 to 1,024 bytes and a RAW job exactly 1,024. Any other length, or the format ZERO or TRIVIAL, ends the job with ``err`` and no reads.

Sub-block reads
---------------

An engine reads the ``ceil(length/64)`` halves of its newer job's block in order: half ``h`` is sub-block ``ptr[h/2]``, upper half when ``h`` is odd. The first half is requested in the cycle the job is taken, with the pointer taken straight from the job. Responses fill the older job's bank first while it still waits for some. A round-robin arbiter picks one engine request per cycle and passes it through a register slice to the port. The engine number of every read is kept in a 16-entry tracking queue, and the port is only requested while this queue has room. Responses are routed to the engine at the head of the queue. Because an engine holds its whole block, it always has room for the data it asks for.

Input buffer
------------

Each engine keeps two banks of 16 line registers of 64 B, one block in each, written as the responses arrive. The parser and the copy stage each read two neighbouring lines of their own job's bank at once. The scan window reads the banks only, so a line enters the window in the cycle after it arrives. A window that took the line straight from the response port placed the port in front of the window tables, which then missed the clock. The scan stage reads no byte past the lines that have arrived.

The length, the response count and the bank of the job being parsed are held in registers of their own, loaded from the next values of the bank registers, so the window select does not pass through a choice by bank number. The window is read in 32 parts of 4 B (``WinCopies``). Each part has its own copy of the bank select and of the parser's line register, because a single register would drive the select of every byte. The parts of the window's second line hold the line after the parser's line, so no add sits in front of their select. The copies carry the ``keep`` attribute, which keeps synthesis from merging them while they share the logic that loads them.

Parser
------

The parser takes the LZ4 jobs of its engine in order, one at a time. A job that starts on an empty engine is parsed from its first cycle, and a job loaded behind another waits until that parse has ended. The parser has two stages. The scan stage finds where the sequences of a cycle start, and the check stage decodes them in full one cycle later. The window and its tables (``jg_dcmp_parse_tab``), the scan stage (``jg_dcmp_parse_scan``) and the check stage (``jg_dcmp_parse_check``) are modules of their own inside ``jg_dcmp_parse``.

The scan window is a register of two input lines (128 B), loaded in every cycle from the line of the scan position, together with tables that decode every byte of the window. The position loop therefore runs from flops through table lookups only and never selects lines. Because the window follows the position one cycle late, the position can lie in either line of the window. A position past the window, after a literal run of more than a line, waits one cycle for the window.

The tables take every byte of the window as the token of a short sequence (no extension bytes, offset inside the window), which gives the position of the next token from the literal code alone, and they hold that position for the token after next as well. For each byte they also hold whether the token after it can be taken in the same cycle and whether that token ends the block, so the chain reads these flags one token early. From its position the scan stage follows these tables for up to five sequences per cycle, and no value it uses is more than two lookups deep. The position register is copied once for each group of tables it reads (seven copies, also kept apart). A sequence with extension bytes, a sequence whose offset lies past the window, and the match part of such a sequence are taken alone, one per cycle, by a full decoder in the first slot, which reads the literal length, start and extension of its token and the extension of its match from the tables. For a token with short literals, one more table holds the position of the next token with the extension count of the match already added, so the first slot reads a single entry for it. A sequence whose literal and match lengths both have extension bytes is split at its offset, like a sequence whose offset lies past the window. Its literals are queued alone and its match is decoded in the next cycle, so the position loop never reads the match extension at the offset it has just looked up. Such a sequence writes at least 34 B in its two cycles, which keeps the rate. The tables hold the extension of the bytes after each byte, shifted by one for the literal length and by two for the match length, so that the position indexes them directly. The offset of a token with an extended literal length is formed in one add, as the token position plus 17, plus 256 for every extension byte of 255, plus the last extension byte. Such a sequence is decoded only when its token lies in the first 120 bytes of the window, so its extension bytes are inside it. When the literals run past the window they are queued alone and the offset is decoded in the next cycle. The scan stage only takes sequences whose bytes have arrived, so the check stage never needs a line that was missing a cycle earlier. An extension with no byte below 255 among the four that the tables look at counts as four bytes long, so a length whose extension runs into a line that has not arrived waits for that line, whatever bytes of an earlier block the bank still holds there. A parse can end before the last literals of its block have arrived.

The check stage decodes each taken sequence and checks every rule of the block format (see Errors). It keeps a registered copy of the scan window and takes the first slot's token and extension lengths from the scan stage. It also takes from the scan stage whether the first slot's literals end the block and whether they are queued alone, because the scan stage compares the same positions, so the queued fields do not wait on these compares. Slots after the first are only taken behind a short first sequence, and all of them hold short sequences, so the tables give the output length of each. The scan stage adds them up for every slot, as the output bytes of the sequences before it (at most 4 of 32 B each, in 8 bits), with two lookups and one add. The check stage adds this sum to its output position, which keeps the first slot's full decode out of both stages' sums. Every taken sequence is pushed, including one that breaks a rule. The error flag is registered in the same cycle, which stops the copy stage before it can read that sequence, and the parser stops as well.

A queued sequence holds absolute positions rather than lengths:

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - field
     - bits
     - meaning
   * - ``lit_end``
     - 11
     - input byte after the last literal
   * - ``lit_delta``
     - 11
     - ``lit_end - match_start`` modulo 2,048, the input address of output byte 0 of the literals
   * - ``match_start``
     - 11
     - output byte where the match starts (the end of the literals)
   * - ``out_end``
     - 11
     - output byte after the match
   * - ``offset``
     - 10
     - match offset
   * - ``last``
     - 1
     - last sequence of the block

The queue is a ring of 128 sequences with head and tail pointers, so neither a push nor the copy stage's pop count moves data. The copy stage reads the five oldest entries from the head pointer. The scan stage runs only while the queue has room for the five sequences it may take and for those the check stage holds. The sequences of the next job follow the last sequence of the current one in the queue, and the copy stage ignores every entry behind a last sequence.

Copy stage
----------

The copy stage builds one 16-B output word per cycle in two steps. It is handed the LZ4 jobs of its engine in order and takes the next one in the cycle the last word of the current one leaves the front step.

The front step looks at the first five queued sequences. For word ``w`` every byte ``16*w + j`` belongs to the first sequence whose ``out_end`` lies past it, and it is a literal byte when it lies before that sequence's ``match_start``. These tests compare the upper bits of the positions with ``w`` and the lower bits with the constant ``j``, so no running sums are formed. Every match is at least 4 B long, and a literal run that is queued alone is at least 3 B long and lies far in the input from the next one, so five sequences always cover the word. A literal byte takes the input address ``lit_delta + 16*w + j``. A match byte whose source lies in an earlier word reads the history. A match byte whose source lies in the same word (an offset of at most ``j``) copies that earlier byte. The front step pops the sequences that end in the word.

The front step starts a word only when the literal bytes of the word have arrived. For each sequence in the word this is its ``lit_end``, or the address after byte 15 when its literals run past the word.

The back step reads every byte's own source, a literal or a history byte, and beside it resolves the chains of copies inside the word by pointer doubling on the byte index alone. The first of the four rounds is taken in the front step, and the back step takes the other three. Each byte then takes the byte that its chain ends at. The word is written into the history and into the line being assembled. Every fourth word completes a line, which goes into a two-entry line queue. The front step does not start a word that completes a line unless the line queue has room.

The history holds the granule's 64 words of 16 B in flops, as 16 banks of one byte. Each of the five sequences in the front step owns a read slot with one read in every bank. Its 16-B source window starts at ``16*w - offset`` and covers each bank exactly once, with the row one higher in the banks below the window's starting bank. No two sequences share a slot, so a word never waits on a bank. The two input lines for the literals start at the line of the word's first literal, which is found from the first sequence with literals in the word.

RAW jobs
--------

A RAW job copies each input line to the line queue as soon as it has arrived and the job before it has ended, one line per cycle.

Lines and completions
---------------------

The line port is fed from a register slice, which takes the head of one engine's line queue per cycle, chosen round-robin. The slice records the engine of each line it holds. Completions pass through their own arbiter and register slice. An engine ends its older job when the port has accepted that job's line 15. Lines leave an engine in order, so the first line 15 accepted since the job became the older one is its own. The done is then held in the engine until the completion arbiter takes it.

Block accept
------------

The engine writes the lines of an LZ4 job as it decodes them, before the check stage has seen the rest of the block, so a line written early may belong to a block that turns out malformed. The engine therefore tells the granule buffer when a job's block is accepted, and the buffer lets reads see the job's lines only from then on. An LZ4 block is accepted in the cycle after the check stage has passed its last sequence with every sequence before it. A RAW job, which is not parsed, is accepted three cycles after it is taken (counted as for the latency below), or four when an LZ4 job of the same engine is accepted in that cycle. A job refused at the start or failed in its parse is never accepted. Each engine drives its own ``accept_valid_o`` and ``accept_entry_o`` from flops, high for exactly one cycle per accepted job and always before the port takes the job's line 15.

The parse runs ahead of the copy by up to the 128 entries of the sequence queue. The accept therefore waits for the block to arrive and for the scan, which takes up to five sequences per cycle, but not for the copy unless more than 128 of the block's sequences are still to be copied. Reads of a streamed granule wait for the accept, which is why the queue is this deep (see Synthesis for its cost). A block whose scan takes one sequence per cycle is accepted only a few lines before its copy ends.

Pipeline
--------

The table lists the stages of an LZ4 job, the registers each ends in, and the cycles each adds from the first data to the first line. The copy stage writes one word per cycle, with the back step of a word beside the front step of the next, so the four words of the first line take four cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - stage
     - registers at its end
     - cycles to the first line
   * - input buffer
     - line register of the bank, written from the response port
     - 1
   * - window load
     - scan window and its tables
     - 0
   * - scan
     - scan position and line with their copies, values for the check stage
     - 1
   * - check
     - sequence queue, error flag, output position
     - 1
   * - sequence queue
     - the five oldest entries, read by the copy front step
     - 1
   * - copy front and back
     - byte sources and the first round of pointer doubling, then the history and the line being assembled
     - 4
   * - line queue
     - two-entry line queue of the engine
     - 1
   * - line slice
     - register slice of the line port
     - 1

Errors
------

A block is malformed, and its job ends with ``err``, in each of these cases:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - rule
   * - input overrun
     - a token, an extension byte, a literal or an offset byte lies at or past ``length``
   * - input underrun
     - the block does not end exactly after the literals of a sequence whose output ends at byte 1,024
   * - output too long or too short
     - the last sequence does not end exactly at 1,024 bytes
   * - offset
     - the offset is 0 or points before the start of the granule
   * - last literals
     - a match ends after byte 1,019, so fewer than 5 literals follow it
   * - last match
     - a match starts after byte 1,012
   * - length overflow
     - four extension bytes of 255 in one length

Lines decoded before the error was found may already have been written, but the job is not accepted. The engine stops reading and takes no further job. Once the failed job is the older one, the engine waits for the reads it has issued and for every line of the engine to leave the unit, sends done with ``err``, and clears its sequence queue and copy stage. It never writes a line index past 15 or a line of another entry.

The lz4 library's ``LZ4_decompress_safe`` accepts an offset of 0. The unit rejects it.

Throughput and latency
----------------------

The figures below were measured with ``make test`` (testbench ``tb_dcmp``, suites ``dcmp_e4`` and ``dcmp_e1`` with four engines and with one), with every port ready on every cycle and a sub-block latency of 2 cycles. The target is one granule per 64 cycles on every engine, 16 B per cycle.

The sustained rate is measured with every valid case queued as back-to-back jobs, five per engine. Between the k-th and the (k + 2 ``NumDcmp``)-th last line every engine turns two granules, so half that span is one granule period of an engine. Spans that start in the first round of jobs are skipped, and the worst span of every case is checked. The tests ``dcmp_rate``, ``dcmp_review_worst`` and ``dcmp_short_sequences`` fail when any case takes more than 64 cycles per granule per engine. The whole list is then queued at once for the bytes per cycle of the unit, which include the cycles that fill the engines at the start.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 15 15 15

   * - cases
     - count
     - worst cycles per granule, four engines
     - worst cycles per granule, one engine
     - B/cycle, list queued, four engines
     - B/cycle, list queued, one engine
   * - corpus granules, LZ4
     - 152
     - 64
     - 64
     - 63.6
     - 16.0
   * - corpus granules, RAW
     - 51
     - 64
     - 19
     - 63.5
     - 53.7
   * - hand-built valid blocks
     - 55
     - 64
     - 64
     - 61.9
     - 16.0

Four engines therefore deliver 64 B per cycle on every valid block tested, including the 128-literal block with 111 aligned 8-B matches, the blocks of one-literal short sequences and the block of the longest short sequences (14 literals and an 18-B match each, ``lit14_match18``), whose output lengths are the largest that the scan tables sum. RAW granules with four engines are bound by the shared sub-block port, which then moves one 64-B half per cycle. The hand-built list queued at once mixes short blocks of very different kinds, which fill the engines unevenly. The blocks whose sequences all have extension bytes (``lit_len_15``, ``match_len_19`` and the like) take one sequence per cycle and still reach 64 cycles, because each of their sequences writes at least 19 B. A sequence with both lengths extended takes two cycles and writes at least 34 B. ``mixed_ext`` holds such sequences among others, and ``lit_len_270`` and ``lit_len_271`` hold only such sequences, but no block in the list repeats the shortest of them (15 literals and a 19-B match). A block of extended sequences that write less than 16 B each would fall below the rate, but LZ4 writes at least 19 B for every sequence with an extension byte.

The single-job latency is measured with one job at a time, from the cycle the job is accepted to the cycle its last line is accepted, both counted:

.. list-table::
   :header-rows: 1
   :widths: 40 10 25 25

   * - cases
     - count
     - job to last line (max, cycles)
     - first data to first line (max, cycles)
   * - corpus granules, LZ4
     - 152
     - 76
     - 11
   * - corpus granules, RAW
     - 51
     - 23
     - 3
   * - hand-built valid blocks
     - 55
     - 76
     - 11
   * - 128 literals, then 111 matches of 8 B from 16-B aligned sources
     - 1
     - 75
     - 10
   * - 1 literal and a 4-B or 5-B match per sequence, and 4-B matches without literals
     - 3
     - 75
     - 10

The first data arrives 4 cycles after the job is taken. A line is written every four cycles once the first has left, so 60 cycles pass from the first line to the last. The first line leaves 10 cycles after the first data: one cycle each for the input buffer, the scan, the check and the sequence queue, four words in the copy stage, and one cycle each in the engine's line queue and the unit's line slice. Blocks that start with a sequence whose bytes run into the second line wait one cycle more. Because the copy stage writes 16 B per cycle, the last line cannot leave earlier than 64 cycles after the first word, which with these pipeline stages gives 75 cycles.

Cover points
------------

The cover points below are SVA ``cover property`` statements at the end of the module that holds their signals. They stand for the decoder points of the test plan.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - cover point
     - module
     - test plan point
   * - ``cp_overlap_match``
     - parse
     - back-reference that overlaps its own output (match longer than its offset)
   * - ``cp_overlap_in_word``
     - copy
     - overlapping back-reference resolved inside one output word
   * - ``cp_match_start_limit``
     - parse
     - match near the end of a block, starting at byte 1,012
   * - ``cp_match_end_limit``
     - parse
     - match near the end of a block, ending at byte 1,019
   * - ``cp_block_error``
     - parse
     - malformed block found by the check stage
   * - ``cp_error_drain``
     - engine
     - malformed block, engine waiting for its reads and lines before done
   * - ``cp_job_refused``
     - engine
     - malformed job refused on its length or format
   * - ``cp_raw_copy``
     - engine
     - RAW copy of a whole granule
   * - ``cp_lit_extension``, ``cp_lit_extension_255``
     - parse
     - extended literal length, and one with an extension byte of 255
   * - ``cp_match_extension``
     - parse
     - extended match length
   * - ``cp_split_literals``
     - parse
     - literal run past the scan window, queued alone
   * - ``cp_window_jump``
     - parse
     - scan position past the window after a long literal run
   * - ``cp_five_sequences``
     - copy
     - five sequences in one output word
   * - ``cp_job_overlap``
     - engine
     - copy stage handed from one job to the next

Synthesis
---------

The figures below are at the slow ASAP7 corner (RVT cells, 2.5 ns clock, 0.75 ns of input and output delay), from the synthesis step of ``make pnr-jg_dcmp_layout`` (the same as ``make synth SYN_TOP=jg_dcmp_layout``) for the unit with one engine and ``make synth SYN_TOP=jg_dcmp`` for the unit with four. The path slack assumes ideal clocks and wires estimated from fan-out, before any repair. The layout estimate adds wires, the clock tree and port buffers after repair.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure
     - one engine
     - four engines
   * - worst path slack
     - +56 ps
     - -339 ps
   * - total negative slack
     - 0
     - -10.9 ns
   * - layout estimate
     - in the implementation document (Repaired RTL)
     - met with 3 ps to spare
   * - cells
     - in the implementation document (Repaired RTL)
     - 1,254,256
   * - registers
     - 46,255
     - 181,659
   * - area
     - 42,928 um2
     - 170,899 um2

The four-engine synthesis takes about 8.5 minutes of processor time and 8.4 GB.

Every loop that carries state from one cycle to the next starts and ends at flops with table lookups or one add between them: the scan position (two lookups of registered tables deep), the head of the sequence queue (one add of the pop count) and the copy word. The window reads the input buffer only, through one line copy per 4 B, and the first slot reads a single table entry per loop. The check stage takes the first slot's end-of-block and split decisions from the scan stage. The 128-entry sequence queue costs about 5,300 flops and 4,200 um2 (11 %) of an engine against a 32-entry queue.

With one engine the worst path before repair lies in the table of the token three ahead (+56 ps), and the layout estimate ends in the copy stage's front step, from the head index of the sequence queue into the first round of pointer doubling (``u_copy.c2_link_q``). The estimate's margin is short of the aim of +100 ps. With four engines the worst paths before repair start at the row register of the copy stage's back step (``u_copy.c2_row1_q``) and end in the line FIFO (-339 ps) and the copy history (-169 ps). The table of the token three ahead, loaded through the bank select copies, misses by up to 121 ps. The estimate of the layout ends in the read pointer of the sequence queue. In the full-size build (``make synth``) the worst path of the whole design before repair ends in a decoder engine's window table, with the slack given in the implementation document (Repaired RTL). The worst path before repair moves between units and stages from run to run, because synthesis gives spare time back for area until its layout estimate just meets the clock. Four engines are too large for one layout, so ``jg_dcmp_layout`` holds the unit with one engine for layout on its own.

Layout
------

``make pnr-jg_dcmp_layout`` lays out the unit with one engine from the shared layout settings, checks setup and hold at the slow (WC) and fast (BC) corners on the extracted wires, and proves the routed netlist equal to the RTL. The equivalence check is cut at registers into ten parts (input buffer, engine control, scan, tables, check, history, copy, FIFOs, ports and the rest). Each part is checked twice, the RTL against the synthesized netlist and the synthesized netlist against the routed one. The layout figures of the unit are in the implementation document (Repaired RTL). That layout (at ``0e93c16``) also has the following figures.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - one engine
   * - hold buffers
     - 3,849
   * - design area
     - 47,368 um2
   * - utilization
     - 44 %

Limitations
-----------

* Before repair, synthesis of the unit with one engine meets the 2.5 ns clock by 56 ps (see Synthesis). Its layout estimate is short of the aim of +100 ps (see the implementation document, Repaired RTL), and the worst path moves between the scan loop, the window tables and the copy stage from run to run. The unit with four engines misses the clock by 339 ps before repair (see Synthesis). The unit is laid out with one engine only (see Layout), and four engines are not laid out.
* The single-job latency is 75 cycles, or 76 for blocks whose first sequence runs into the second line, against the 70 cycles that the cache-hit budget gives the decode. It grew by one cycle when the window stopped reading the response port. The copy stage writes 16 B per cycle, so the last line leaves at least 64 cycles after the first word, and 68 cycles after the job is taken even with no stage between the first data and the copy.
* An engine holds two input buffer banks and registered scan tables, a 128-entry sequence queue, about 43,000 flops, and the check stage keeps its own copy of the scan window.
