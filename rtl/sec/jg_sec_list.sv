module jg_sec_list
  import jg_pkg::*;
#(
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    parameter int unsigned ListWords = 64,
    localparam int unsigned WordIdxW = $clog2(ListWords),
    localparam int unsigned BeatW = 32 * ((ListWords < DataW / 32) ? ListWords : DataW / 32)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // commands
    input  logic                       spill_i,
    input  logic       [          6:0] spill_count_i,
    input  logic                       refill_i,
    input  logic                       drop_i,
    output logic                       idle_o,
    // spill source, where a word marked none was withdrawn and is written invalid
    input  logic                       src_valid_i,
    input  logic                       src_none_i,
    input  jg_sector_t                 src_sector_i,
    output logic                       src_pop_o,
    output jg_sector_t                 list_o,
    output logic       [ WordIdxW-1:0] word_o,
    // one-beat rewrite of a list sector, and one word a refill must leave out
    input  logic                       patch_i,
    input  logic       [DramAddrW-1:0] patch_addr_i,
    input  logic       [    BeatW-1:0] patch_data_i,
    output logic                       patch_done_o,
    input  logic                       skip_valid_i,
    input  jg_sector_t                 skip_list_i,
    input  logic       [ WordIdxW-1:0] skip_word_i,
    output logic                       skip_o,
    input  logic                       stack_dec_i,
    // refill sink
    output logic                       sink_push_o,
    output jg_sector_t                 sink_sector_o,
    input  logic                       sink_ready_i,
    // stack state
    output logic                       head_valid_o,
    output jg_sector_t                 head_o,
    output logic       [    SectorW:0] stack_count_o,
    output logic                       writes_pending_o,
    // DRAM client
    output logic                       mreq_valid_o,
    input  logic                       mreq_ready_i,
    output mreq_t                      mreq_o,
    output logic                       mw_valid_o,
    input  logic                       mw_ready_i,
    output mwdata_t                    mw_o,
    input  logic                       mr_valid_i,
    output logic                       mr_ready_o,
    input  mrdata_t                    mr_i,
    input  logic                       mb_valid_i,
    input  logic                       mb_err_i,
    // list read errors
    output logic                       err_valid_o,
    output jg_err_t                    err_o
);

  localparam int unsigned WordsPerLine = DataW / 32;
  localparam int unsigned WordsPerBeat = (ListWords < WordsPerLine) ? ListWords : WordsPerLine;
  localparam int unsigned BeatWordW = $clog2(WordsPerBeat);
  localparam int unsigned ListBeats = ListWords / WordsPerBeat;
  localparam int unsigned WrCountW = 3;
  localparam int unsigned SectorBits = 32 * ListWords;

  typedef enum logic [3:0] {
    StIdle,
    StSpillLink,
    StSpillBuild,
    StSpillSend,
    StRefillBeat,
    StRefillWords,
    StSpillEnd,
    StRefillEnd,
    StRetrySend,
    StPatchSend,
    StPatchEnd,
    StRetryEnd
  } state_e;

  typedef logic [SectorW:0] count_t;
  typedef logic signed [7:0] delta_t;

  state_e                        state_q;
  jg_sector_t                    list_q;
  logic          [ WordIdxW-1:0] word_q;
  logic          [          6:0] left_q;
  logic          [          6:0] listed_q;
  logic          [DramAddrW-1:0] mreq_addr_q;
  logic          [          1:0] mreq_beats_q;
  logic                          skip_hit;
  logic                          write_err_q;
  logic          [ SectorBits-1:0] sector_q;
  logic                          any_err_q;
  logic                          mreq_pending_q;
  logic                          mreq_we_q;
  logic                          head_valid_q;
  jg_sector_t                    head_q;
  logic                          next_valid_q;
  jg_sector_t                    next_q;
  count_t                        stack_count_q;
  delta_t                        stack_delta_q;
  count_t                        stack_step;
  logic                          mw_valid_q;
  logic                          mw_last_q;
  logic                          mr_ready_q;
  logic          [          6:0] pushed_q;
  logic          [ WrCountW-1:0] writes_q;
  logic                          err_valid_q;
  jg_err_t                       err_q;

  jg_list_word_t                 spill_word;
  jg_list_word_t                 refill_word;
  logic                          spill_step;
  logic                          spill_end;
  logic                          refill_end;
  logic                          refill_step;
  logic                          word_is_last_of_beat;
  logic          [          1:0] word_beat;
  logic                          word_beat_last;

  logic                          unused_bits;
  assign unused_bits = ^{mr_i.last, refill_word.rsvd};

  assign word_is_last_of_beat = (word_q[BeatWordW-1:0] == BeatWordW'(WordsPerBeat - 1));
  assign word_beat = 2'(word_q >> BeatWordW);
  assign word_beat_last = (word_beat == 2'(ListBeats - 1));

  // next word of a spilled list sector
  always_comb begin
    spill_word = '0;
    if (word_q == '0) begin
      spill_word.valid  = head_valid_q;
      spill_word.sector = head_q;
    end else if (left_q != '0) begin
      spill_word.valid  = !src_none_i;
      spill_word.sector = src_sector_i;
    end
  end

  assign spill_step = (state_q == StSpillBuild) && ((word_q == '0) || (left_q == '0) || src_valid_i);
  assign src_pop_o = ((state_q == StSpillLink) && src_valid_i) ||
                     (spill_step && (word_q != '0) && (left_q != '0));

  // next word of a refilled list sector. Word 0 is the link, and the list sector itself goes to
  // the pool last, so it stays untouched until the refill is complete
  assign refill_word = jg_list_word_t'(sector_q[32*word_q+:32]);
  assign refill_step = (state_q == StRefillWords) && sink_ready_i;

  always_comb begin
    sink_push_o   = 1'b0;
    sink_sector_o = refill_word.sector;
    if (refill_step) begin
      sink_push_o = (word_q != '0) && refill_word.valid && !skip_hit;
    end else if (refill_end) begin
      sink_push_o   = 1'b1;
      sink_sector_o = list_q;
    end
  end

  assign skip_hit = skip_valid_i && (skip_list_i == list_q) && (skip_word_i == word_q);
  assign skip_o = refill_step && (word_q != '0) && skip_hit;
  assign list_o = list_q;
  assign word_o = word_q;

  // DRAM client
  assign mreq_valid_o = mreq_pending_q;
  always_comb begin
    mreq_o          = '0;
    mreq_o.we       = mreq_we_q;
    mreq_o.addr     = mreq_addr_q;
    mreq_o.beats_m1 = mreq_beats_q;
  end

  assign mw_valid_o = mw_valid_q;
  assign mw_o.data = DataW'(sector_q[BeatW*word_beat+:BeatW]);
  assign mw_o.last = mw_last_q;
  assign mr_ready_o = mr_ready_q;

  // a beat can be taken before its request, so the end of a write waits for both
  assign patch_done_o = (state_q == StPatchEnd) && (!mreq_pending_q || mreq_ready_i);

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      list_q         <= '0;
      word_q         <= '0;
      left_q         <= '0;
      listed_q       <= '0;
      mreq_addr_q    <= '0;
      mreq_beats_q   <= '0;
      write_err_q    <= 1'b0;
      any_err_q      <= 1'b0;
      mreq_pending_q <= 1'b0;
      mreq_we_q      <= 1'b0;
      mw_valid_q     <= 1'b0;
      mw_last_q      <= 1'b0;
      mr_ready_q     <= 1'b0;
      head_valid_q   <= 1'b0;
      head_q         <= '0;
      next_valid_q   <= 1'b0;
      next_q         <= '0;
      pushed_q       <= '0;
      writes_q       <= '0;
      err_valid_q    <= 1'b0;
      err_q          <= '0;
    end else begin
      err_valid_q <= 1'b0;

      if (mreq_valid_o && mreq_ready_i) begin
        mreq_pending_q <= 1'b0;
      end

      if ((mreq_valid_o && mreq_ready_i && mreq_we_q) && !mb_valid_i) begin
        writes_q <= writes_q + 1'b1;
      end else if (!(mreq_valid_o && mreq_ready_i && mreq_we_q) && mb_valid_i) begin
        writes_q <= writes_q - 1'b1;
      end

      // a failed list write is sent again from the sector held here
      if (mb_valid_i && mb_err_i) begin
        write_err_q <= 1'b1;
      end

      case (state_q)
        StIdle: begin
          if (drop_i) begin
            head_valid_q <= 1'b0;
          end else if (write_err_q && !writes_pending_o) begin
            write_err_q    <= 1'b0;
            mreq_pending_q <= 1'b1;
            mw_valid_q     <= 1'b1;
            mw_last_q      <= (mreq_beats_q == '0);
            word_q         <= WordIdxW'(WordsPerBeat - 1);
            state_q        <= StRetrySend;
          end else if (patch_i) begin
            sector_q[BeatW-1:0] <= patch_data_i;
            word_q         <= WordIdxW'(WordsPerBeat - 1);
            mreq_addr_q    <= patch_addr_i;
            mreq_beats_q   <= 2'd0;
            mreq_pending_q <= 1'b1;
            mreq_we_q      <= 1'b1;
            mw_valid_q     <= 1'b1;
            mw_last_q      <= 1'b1;
            state_q        <= StPatchSend;
          end else if (spill_i) begin
            left_q   <= spill_count_i - 1'b1;
            listed_q <= '0;
            state_q  <= StSpillLink;
          end else if (refill_i) begin
            list_q         <= head_q;
            mreq_addr_q    <= {head_q, 8'h00};
            mreq_beats_q   <= 2'(ListBeats - 1);
            mreq_pending_q <= 1'b1;
            mreq_we_q      <= 1'b0;
            mr_ready_q     <= 1'b1;
            word_q         <= '0;
            pushed_q       <= '0;
            any_err_q      <= 1'b0;
            state_q        <= StRefillBeat;
          end
        end

        // spill: the first sector popped holds the list
        StSpillLink: begin
          if (src_valid_i) begin
            list_q         <= src_sector_i;
            mreq_addr_q    <= {src_sector_i, 8'h00};
            mreq_beats_q   <= 2'(ListBeats - 1);
            mreq_pending_q <= 1'b1;
            mreq_we_q      <= 1'b1;
            word_q         <= '0;
            state_q        <= StSpillBuild;
          end
        end

        StSpillBuild: begin
          if (spill_step) begin
            sector_q[32*word_q+:32] <= spill_word;
            if ((word_q != '0) && (left_q != '0)) begin
              left_q   <= left_q - 1'b1;
              listed_q <= listed_q + 7'(!src_none_i);
            end
            if (word_is_last_of_beat) begin
              mw_valid_q <= 1'b1;
              mw_last_q  <= (word_q == '1);
              state_q    <= StSpillSend;
            end else begin
              word_q <= word_q + 1'b1;
            end
          end
        end

        StSpillSend: begin
          if (mw_ready_i) begin
            mw_valid_q <= 1'b0;
            mw_last_q  <= 1'b0;
            if (word_q == '1) begin
              state_q <= StSpillEnd;
            end else begin
              word_q  <= word_q + 1'b1;
              state_q <= StSpillBuild;
            end
          end
        end

        StSpillEnd: begin
          if (spill_end) begin
            head_valid_q <= 1'b1;
            head_q       <= list_q;
            state_q      <= StIdle;
          end
        end

        // refill: the whole list sector is read first, and nothing is taken from a sector with a
        // failed beat. The head stays, so the next refill reads it again
        StRefillBeat: begin
          if (mr_valid_i) begin
            sector_q[BeatW*word_beat+:BeatW] <= mr_i.data[BeatW-1:0];
            any_err_q <= any_err_q || mr_i.err;
            word_q    <= word_q + WordIdxW'(WordsPerBeat);
            if (word_beat_last) begin
              mr_ready_q <= 1'b0;
              state_q    <= (any_err_q || mr_i.err) ? StRefillEnd : StRefillWords;
            end
          end
        end

        StRefillWords: begin
          if (refill_step) begin
            if (word_q == '0) begin
              next_valid_q <= refill_word.valid;
              next_q       <= refill_word.sector;
            end
            pushed_q <= pushed_q + 7'(sink_push_o);
            word_q   <= word_q + 1'b1;
            if (word_q == '1) begin
              state_q <= StRefillEnd;
            end
          end
        end

        StRefillEnd: begin
          if (any_err_q) begin
            err_valid_q <= 1'b1;
            err_q.code  <= ErrListRead;
            err_q.addr  <= (DramAddrW + 1)'({list_q, 8'h00});
            state_q     <= StIdle;
          end else if (sink_ready_i) begin
            head_valid_q <= next_valid_q;
            head_q       <= next_q;
            state_q      <= StIdle;
          end
        end

        // a failed list write or rewrite is sent again with the same request and beats
        StRetrySend: begin
          if (mw_ready_i) begin
            if (word_beat == mreq_beats_q) begin
              mw_valid_q <= 1'b0;
              mw_last_q  <= 1'b0;
              state_q    <= StRetryEnd;
            end else begin
              mw_last_q <= (word_beat + 1'b1 == mreq_beats_q);
              word_q    <= word_q + WordIdxW'(WordsPerBeat);
            end
          end
        end

        StRetryEnd: begin
          if (!mreq_pending_q || mreq_ready_i) begin
            state_q <= StIdle;
          end
        end

        StPatchSend: begin
          if (mw_ready_i) begin
            mw_valid_q <= 1'b0;
            mw_last_q  <= 1'b0;
            state_q    <= StPatchEnd;
          end
        end

        StPatchEnd: begin
          if (patch_done_o) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // stack count: a finished spill adds its sectors, a refill takes what it pushed. The change
  // is registered first, so the count takes one add a cycle
  assign stack_step = {{(SectorW - 7) {stack_delta_q[7]}}, stack_delta_q};
  assign spill_end  = (state_q == StSpillEnd) && (!mreq_pending_q || mreq_ready_i);
  assign refill_end = (state_q == StRefillEnd) && !any_err_q && sink_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_count_q <= '0;
      stack_delta_q <= '0;
    end else if ((state_q == StIdle) && drop_i) begin
      stack_count_q <= '0;
      stack_delta_q <= '0;
    end else begin
      stack_count_q <= stack_count_q + stack_step;
      stack_delta_q <= (spill_end ? delta_t'(listed_q) + delta_t'(1) : delta_t'(0)) -
                       (refill_end ? delta_t'(pushed_q) + delta_t'(1) : delta_t'(0)) -
                       delta_t'(stack_dec_i);
    end
  end

  // one list write at a time, held until its response is good
  assign idle_o           = (state_q == StIdle) && !mreq_pending_q && !write_err_q &&
                            (writes_q == '0);
  assign head_valid_o     = head_valid_q;
  assign head_o           = head_q;
  assign stack_count_o    = stack_count_q + stack_step;
  assign writes_pending_o = (writes_q != '0);
  assign err_valid_o      = err_valid_q;
  assign err_o            = err_q;

`ifndef SYNTHESIS
  a_spill_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spill_i && (state_q == StIdle) |-> (spill_count_i != '0) && (spill_count_i <= 7'(ListWords)));
  a_refill_needs_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_i && (state_q == StIdle) && !spill_i && !drop_i |-> head_valid_q);
  a_mreq_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mreq_valid_o && !mreq_ready_i |=> mreq_valid_o && $stable(
      mreq_o
  ));
  a_mw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mw_valid_o && !mw_ready_i |=> mw_valid_o && $stable(
      mw_o
  ));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mb_valid_i |-> writes_q != '0 || (mreq_valid_o && mreq_ready_i && mreq_we_q));
  a_refill_in_stack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StRefillEnd |-> stack_count_o > count_t'(pushed_q));
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= WrCountW'(1));

  // cover points
  cp_spill_source_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StSpillBuild) && (word_q != '0) && (left_q != '0) && !src_valid_i);
  cp_spill_write_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mw_valid_q && !mw_ready_i);
  cp_refill_read_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mr_ready_q && !mr_valid_i);
  cp_refill_pool_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StRefillWords) && !sink_ready_i);
  cp_write_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == StRetrySend);
  cp_refill_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StRefillEnd) && any_err_q && head_valid_q);
`endif

endmodule
