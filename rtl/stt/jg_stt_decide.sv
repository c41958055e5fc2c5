module jg_stt_decide
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter type op_t = logic,
    parameter type row_t = logic,
    parameter type mreq_t = jg_mreq_t,
    parameter int unsigned Ways = 4,
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned MshrW = 4,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned TagW = LineW - SetW,
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic          [               4:0] stt_base_i,
    input  logic                               s3_valid_i,
    input  op_t                                s3_op_i,
    input  row_t                               s3_row_i,
    // the way of the line, flush candidates and victim
    input  logic                               hit_i,
    input  logic          [          WayW-1:0] hit_way_i,
    input  logic          [EntriesPerLine-1:0] hit_dirty_i,
    input  logic          [EntriesPerLine-1:0] hit_lost_i,
    input  logic                               hit_writing_i,
    input  logic          [               1:0] hit_fails_i,
    input  logic          [EntriesPerLine-1:0] hit_unknown_i,
    input  logic                               entry_unknown_i,
    input  logic          [          Ways-1:0] dirty_vec_i,
    input  logic          [          WayW-1:0] dirty_way_i,
    input  logic                               dirty_more_i,
    input  logic          [          WayW-1:0] install_way_i,
    input  logic                               install_found_i,
    input  logic          [          WayW-1:0] clean_way_i,
    input  logic                               clean_found_i,
    input  logic                               install_stuck_i,
    output logic          [          Ways-1:0] flush_sent_ways_o,
    output logic          [      SttSlots-1:0] flush_sent_slots_o,
    // spare line and refused-line slots
    input  spare_t                             spare_i,
    output spare_next_t                        spare_next_o,
    input  slot_t                              slot_i,
    output slot_act_t                          slot_act_o,
    // miss table and fill
    input  logic                               mshr_match_i,
    input  logic          [         MshrW-1:0] mshr_match_idx_i,
    input  logic          [         MshrW-1:0] mshr_alloc_idx_i,
    output logic                               mshr_alloc_o,
    output logic                               park_o,
    output logic          [         MshrW-1:0] park_idx_o,
    output park_t                              park_data_o,
    output logic                               replay_done_o,
    input  logic                               fill_err_i,
    input  logic                               retried_i,
    output logic                               fill_done_o,
    output logic                               fill_failed_o,
    output logic                               fill_retry_o,
    output logic          [          WayW-1:0] fill_way_o,
    // bypass and refill state
    input  logic                               bypass_active_i,
    input  logic          [         MshrW-1:0] bypass_mshr_i,
    input  logic          [EntriesPerLine-1:0] bypass_written_i,
    input  jg_stt_entry_t                      bypass_entry_i,
    output logic                               bypass_start_o,
    output logic                               bypass_write_o,
    output logic                               s3_bypass_o,
    input  logic                               refill_valid_i,
    input  logic                               refill_need_i,
    input  logic                               refill_more_i,
    output logic                               refill_post_o,
    output logic                               refill_alloc_o,
    output logic          [         MshrW-1:0] refill_idx_o,
    // tag row, entry arrays and DRAM line requests
    output logic                               tag_we_o,
    output logic          [          SetW-1:0] tag_waddr_o,
    output row_t                               tag_wdata_o,
    output logic          [EntriesPerLine-1:0] data_req_o,
    output logic                               data_we_o,
    output logic          [     SetW+WayW-1:0] data_addr_o,
    output logic                               install_write_o,
    output logic                               install_pop_o,
    output logic                               mq_push_o,
    output mreq_t                              mq_data_o,
    output logic          [EntriesPerLine-1:0] mq_mask_o,
    output logic                               mq_slot_o,
    output logic                               s4_next_valid_o,
    output out_t                               s4_next_o,
    // credits and events
    output logic                               s3_scan_done_o,
    output logic                               rsp_release_o,
    output logic                               miss_o,
    output logic                               install_err_o,
    output logic                               give_up_o,
    output logic                               lost_o
);

  // consecutive failed writes of a line before its entries are poisoned
  localparam int unsigned WriteTries = 3;

  typedef logic [LineW-1:0] line_t;

  function automatic logic [DramAddrW-1:0] line_addr(logic [4:0] base, line_t line);
    return {base, line, 6'h00};
  endfunction

  line_t                              s3_line;
  logic          [          SetW-1:0] s3_set;
  logic          [          TagW-1:0] s3_tag;
  logic          [               1:0] s3_idx;
  logic                               s3_bypass;
  logic                               fatal_q;
  logic                               spare_more;
  logic                               spare_flush;
  logic                               slot_more;
  logic          [          Ways-1:0] flush_sent_ways_q;
  logic                               flush_sent_spare_q;
  logic          [      SttSlots-1:0] flush_sent_slots_q;
  logic          [EntriesPerLine-1:0] bresp_mask;
  jg_stt_entry_t                      read_entry;
  logic          [EntriesPerLine-1:0] install_mask;

  assign s3_line = s3_op_i.granule[GranuleW-1:2];
  assign s3_set = s3_line[SetW-1:0];
  assign s3_tag = s3_line[LineW-1:SetW];
  assign s3_idx = s3_op_i.granule[1:0];

  assign spare_flush = spare_i.in_set && spare_i.writable && !flush_sent_spare_q;
  assign spare_more = spare_i.in_set && !flush_sent_spare_q &&
                      ((spare_i.writing && (spare_i.dirty != '0)) ||
                       (spare_i.writable && (dirty_vec_i != '0)));

  assign bresp_mask = s3_op_i.entry[EntriesPerLine-1:0];
  assign slot_more = slot_i.flush_more ||
                     (slot_i.flush_found && ((dirty_vec_i != '0) || spare_flush));

  // A refused write makes its line dirty again at once, so a visit that wrote every dirty line
  // until none was left could go on without end. Each visit writes a line at most once, and the
  // second pass of the step writes the refused lines again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sent_ways_q  <= '0;
      flush_sent_spare_q <= 1'b0;
      flush_sent_slots_q <= '0;
    end else if (s3_valid_i && (s3_op_i.kind == OpFlush)) begin
      if (s3_scan_done_o) begin
        flush_sent_ways_q  <= '0;
        flush_sent_spare_q <= 1'b0;
        flush_sent_slots_q <= '0;
      end else begin
        if (dirty_vec_i != '0) begin
          flush_sent_ways_q[dirty_way_i] <= 1'b1;
        end
        if ((dirty_vec_i == '0) && spare_flush) begin
          flush_sent_spare_q <= 1'b1;
        end
        if (slot_act_o.flush_write) begin
          flush_sent_slots_q[slot_i.flush_slot] <= 1'b1;
        end
      end
    end
  end

  assign flush_sent_ways_o  = flush_sent_ways_q;
  assign flush_sent_slots_o = flush_sent_slots_q;

  // only a FORMAT sends UnitZero, and it ends the fatal state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else if (lost_o) begin
      fatal_q <= 1'b1;
    end else if (s3_valid_i && (s3_op_i.kind == OpZero)) begin
      fatal_q <= 1'b0;
    end
  end

  assign s3_bypass = s3_valid_i && s3_op_i.replay && bypass_active_i &&
                     (s3_op_i.mshr == bypass_mshr_i);
  assign s3_bypass_o = s3_bypass;

  // The entry a read would take from flops is chosen from the compares alone, off the path of
  // the stage 3 decisions. Way reads ignore it.
  assign read_entry = slot_i.held ? slot_i.held_entry : spare_i.hit ? spare_i.entry :
                      bypass_entry_i;

  always_comb begin
    tag_we_o = 1'b0;
    tag_waddr_o = s3_set;
    tag_wdata_o = s3_row_i;
    data_req_o = '0;
    data_we_o = 1'b0;
    data_addr_o = {s3_set, hit_way_i};
    mq_push_o = 1'b0;
    mq_data_o = '0;
    mq_mask_o = '0;
    mq_slot_o = 1'b0;
    slot_act_o.keep = 1'b0;
    slot_act_o.keep_write = 1'b0;
    slot_act_o.keep_poison = 1'b0;
    slot_act_o.clear = 1'b0;
    slot_act_o.clear_mask = EntriesPerLine'(1) << s3_idx;
    slot_act_o.flush_write = 1'b0;
    slot_act_o.bresp = 1'b0;
    slot_act_o.complete = 1'b0;
    lost_o = 1'b0;
    mshr_alloc_o = 1'b0;
    park_o = 1'b0;
    park_idx_o = mshr_match_idx_i;
    park_data_o = '{
        write: (s3_op_i.kind == OpWrite),
        id: s3_op_i.id,
        idx: s3_idx,
        entry: s3_op_i.entry
    };
    replay_done_o = 1'b0;
    fill_done_o = 1'b0;
    fill_failed_o = 1'b0;
    fill_way_o = install_way_i;
    install_write_o = 1'b0;
    install_mask = '1;
    install_pop_o = 1'b0;
    install_err_o = 1'b0;
    give_up_o = 1'b0;
    fill_retry_o = 1'b0;
    rsp_release_o = 1'b0;
    miss_o = 1'b0;
    s3_scan_done_o = 1'b0;
    s4_next_valid_o = 1'b0;
    s4_next_o = '{
        kind: OutNone,
        id: s3_op_i.id,
        granule: s3_op_i.granule,
        err: 1'b0,
        poison: '0,
        bypass: 1'b0,
        spare: 1'b0,
        refused: 1'b0,
        slot: slot_i.flush_slot,
        entry: read_entry
    };
    bypass_start_o = 1'b0;
    bypass_write_o = 1'b0;
    spare_next_o.take = 1'b0;
    spare_next_o.write = 1'b0;
    spare_next_o.fill_mask = '0;
    spare_next_o.valid = spare_i.valid;
    spare_next_o.dirty = spare_i.dirty;
    spare_next_o.lost = spare_i.lost;
    spare_next_o.writing = spare_i.writing;
    spare_next_o.fails = spare_i.fails;
    refill_alloc_o = 1'b0;
    refill_idx_o = mshr_alloc_idx_i;
    refill_post_o = 1'b0;

    if (s3_valid_i) begin
      case (s3_op_i.kind)
        OpRead, OpWrite: begin
          if (s3_op_i.replay) begin
            replay_done_o = 1'b1;
          end
          if (s3_bypass) begin
            // Each update goes to DRAM in a write of the whole line, fill and updates merged, and
            // stays in a slot until a write succeeds. After a failed fill it is kept poisoned.
            s4_next_o.bypass = 1'b1;
            if (s3_op_i.kind == OpRead) begin
              s4_next_valid_o = 1'b1;
              s4_next_o.kind  = OutRsp;
              s4_next_o.err   = s3_op_i.failed && !bypass_written_i[s3_idx];
            end else begin
              slot_act_o.keep = 1'b1;
              lost_o    = !slot_i.room;
              if (s3_op_i.failed) begin
                slot_act_o.keep_poison = 1'b1;
              end else begin
                slot_act_o.keep_write = 1'b1;
                mq_slot_o             = slot_i.room;
                bypass_write_o        = 1'b1;
                s4_next_valid_o       = 1'b1;
                s4_next_o.kind        = OutLine;
                mq_push_o             = 1'b1;
                mq_data_o.we          = 1'b1;
                mq_data_o.addr        = line_addr(stt_base_i, s3_line);
                mq_mask_o             = bypass_written_i | (EntriesPerLine'(1) << s3_idx);
              end
            end
          end else if (!s3_op_i.replay && mshr_match_i) begin
            park_o        = 1'b1;
            rsp_release_o = (s3_op_i.kind == OpRead);
          end else if (spare_i.hit && (s3_op_i.replay || !spare_i.unknown[s3_idx])) begin
            if (s3_op_i.kind == OpRead) begin
              s4_next_valid_o  = 1'b1;
              s4_next_o.kind   = OutRsp;
              s4_next_o.bypass = 1'b1;
              s4_next_o.err    = spare_i.unknown[s3_idx];
              s4_next_o.poison = spare_i.lost & spare_i.dirty;
            end else begin
              spare_next_o.write         = 1'b1;
              slot_act_o.clear           = 1'b1;
              spare_next_o.dirty[s3_idx] = 1'b1;
              spare_next_o.lost[s3_idx]  = s3_op_i.replay && s3_op_i.failed;
            end
          end else if (hit_i && (s3_op_i.replay || !entry_unknown_i)) begin
            // replays of a line whose fill failed twice find unknown entries: reads get an error
            // and writes stay here as poisoned updates
            if (s3_op_i.kind == OpRead) begin
              s4_next_valid_o = 1'b1;
              s4_next_o.kind  = OutRsp;
              if (entry_unknown_i) begin
                s4_next_o.err = 1'b1;
              end else begin
                data_req_o[s3_idx] = 1'b1;
                s4_next_o.poison   = hit_lost_i & hit_dirty_i;
              end
            end else begin
              data_req_o[s3_idx] = 1'b1;
              data_we_o = 1'b1;
              slot_act_o.clear = 1'b1;
              tag_we_o = 1'b1;
              tag_wdata_o[hit_way_i].dirty[s3_idx] = 1'b1;
              tag_wdata_o[hit_way_i].lost[s3_idx] = s3_op_i.replay && s3_op_i.failed;
            end
          end else begin
            miss_o         = 1'b1;
            mshr_alloc_o   = 1'b1;
            park_o         = 1'b1;
            park_idx_o     = mshr_alloc_idx_i;
            rsp_release_o  = (s3_op_i.kind == OpRead);
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end
        end

        OpInstall: begin
          if (fill_err_i && !retried_i) begin
            fill_retry_o   = 1'b1;
            install_pop_o  = 1'b1;
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end else if (hit_i) begin
            // the line is here with unknown entries, and the fill completes them
            fill_done_o = 1'b1;
            fill_way_o  = hit_way_i;
            if (fill_err_i) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
              install_pop_o = 1'b1;
            end else begin
              install_write_o = 1'b1;
              install_mask = hit_unknown_i;
              tag_we_o = 1'b1;
              tag_wdata_o[hit_way_i].lost = hit_lost_i & hit_dirty_i;
            end
          end else if (spare_i.hit) begin
            fill_done_o   = 1'b1;
            install_pop_o = 1'b1;
            if (fill_err_i) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
            end else begin
              spare_next_o.fill_mask = spare_i.unknown;
              spare_next_o.lost    = spare_i.lost & spare_i.dirty;
            end
          end else if (install_found_i) begin
            // A line read that failed twice is installed with every entry unknown. The entries
            // that a slot holds move into the way as updates, poisoned if DRAM refused them.
            fill_done_o                      = 1'b1;
            tag_we_o                         = 1'b1;
            tag_wdata_o[install_way_i]       = '{valid: 1'b1, tag: s3_tag, default: '0};
            tag_wdata_o[install_way_i].dirty = slot_i.line_held;
            tag_wdata_o[install_way_i].lost  = slot_i.line_poison;
            slot_act_o.clear                 = 1'b1;
            slot_act_o.clear_mask            = '1;
            install_write_o                  = 1'b1;
            if (fill_err_i) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
              install_mask = slot_i.line_held;
              tag_wdata_o[install_way_i].lost = ~slot_i.line_held | slot_i.line_poison;
              if (slot_i.line_held == '0) begin
                install_write_o = 1'b0;
                install_pop_o   = 1'b1;
              end
            end
          end else if (install_stuck_i && spare_i.free) begin
            fill_done_o            = 1'b1;
            install_pop_o          = 1'b1;
            spare_next_o.take      = 1'b1;
            spare_next_o.valid     = 1'b1;
            spare_next_o.dirty     = slot_i.line_held;
            spare_next_o.lost      = slot_i.line_poison;
            spare_next_o.writing   = 1'b0;
            spare_next_o.fails     = '0;
            spare_next_o.fill_mask = '1;
            slot_act_o.clear       = 1'b1;
            slot_act_o.clear_mask  = '1;
            if (fill_err_i) begin
              fill_failed_o   = 1'b1;
              install_err_o   = 1'b1;
              spare_next_o.lost    = ~slot_i.line_held | slot_i.line_poison;
              spare_next_o.fill_mask = slot_i.line_held;
            end
          end else if (install_stuck_i && spare_i.retry) begin
            spare_next_o.writing = 1'b1;
            spare_next_o.dirty   = '0;
            mq_push_o            = 1'b1;
            mq_data_o.we         = 1'b1;
            mq_data_o.addr       = line_addr(stt_base_i, spare_i.line);
            mq_mask_o            = spare_i.dirty;
            s4_next_valid_o      = 1'b1;
            s4_next_o.kind       = OutLine;
            s4_next_o.spare      = 1'b1;
            s4_next_o.poison     = spare_i.lost & spare_i.dirty;
          end else if (install_stuck_i && !spare_i.waits) begin
            // a line read that failed twice is served too: reads fail and updates stay poisoned
            fill_done_o = 1'b1;
            bypass_start_o = 1'b1;
            slot_act_o.complete = !fill_err_i;
            if (fill_err_i) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
            end
          end else if (clean_found_i) begin
            data_req_o = '1;
            data_addr_o = {s3_set, clean_way_i};
            tag_we_o = 1'b1;
            tag_wdata_o[clean_way_i].dirty = '0;
            tag_wdata_o[clean_way_i].writing = 1'b1;
            mq_push_o = 1'b1;
            mq_data_o.we = 1'b1;
            mq_data_o.addr = line_addr(stt_base_i, {s3_row_i[clean_way_i].tag, s3_set});
            mq_mask_o = s3_row_i[clean_way_i].dirty;
            s4_next_valid_o = 1'b1;
            s4_next_o.kind = OutLine;
            s4_next_o.poison = s3_row_i[clean_way_i].lost & s3_row_i[clean_way_i].dirty;
          end
        end

        OpFlush: begin
          // a line with updates beside unknown entries is read again, and the next pass writes it
          refill_post_o = refill_need_i && !refill_valid_i;
          s3_scan_done_o = !dirty_more_i && !spare_more && !slot_more &&
                           !(refill_need_i && refill_valid_i) && !(refill_post_o && refill_more_i);
          if ((dirty_vec_i == '0) && spare_flush) begin
            spare_next_o.writing = 1'b1;
            spare_next_o.dirty   = '0;
            mq_push_o            = 1'b1;
            mq_data_o.we         = 1'b1;
            mq_data_o.addr       = line_addr(stt_base_i, spare_i.line);
            mq_mask_o            = spare_i.dirty;
            s4_next_valid_o      = 1'b1;
            s4_next_o.kind       = OutLine;
            s4_next_o.spare      = 1'b1;
            s4_next_o.poison     = spare_i.lost & spare_i.dirty;
          end
          if ((dirty_vec_i == '0) && !spare_flush && slot_i.flush_found) begin
            slot_act_o.flush_write = 1'b1;
            mq_slot_o              = 1'b1;
            mq_push_o              = 1'b1;
            mq_data_o.we           = 1'b1;
            mq_data_o.addr         = line_addr(stt_base_i, slot_i.flush_line);
            mq_mask_o              = slot_i.flush_mask;
            s4_next_valid_o        = 1'b1;
            s4_next_o.kind         = OutLine;
            s4_next_o.refused      = 1'b1;
            s4_next_o.poison       = slot_i.flush_poison;
          end
          if (dirty_vec_i != '0) begin
            data_req_o = '1;
            data_addr_o = {s3_set, dirty_way_i};
            tag_we_o = 1'b1;
            tag_wdata_o[dirty_way_i].dirty = '0;
            tag_wdata_o[dirty_way_i].writing = 1'b1;
            mq_push_o = 1'b1;
            mq_data_o.we = 1'b1;
            mq_data_o.addr = line_addr(stt_base_i, {s3_row_i[dirty_way_i].tag, s3_set});
            mq_mask_o = s3_row_i[dirty_way_i].dirty;
            s4_next_valid_o = 1'b1;
            s4_next_o.kind = OutLine;
            s4_next_o.poison = s3_row_i[dirty_way_i].lost & s3_row_i[dirty_way_i].dirty;
          end
        end

        // lines with updates that DRAM has not taken stay, except in the pass after reset
        OpDrop: begin
          tag_we_o = 1'b1;
          for (int w = 0; w < Ways; w++) begin
            if (s3_op_i.failed || !s3_row_i[w].valid ||
                ((s3_row_i[w].dirty == '0) && !s3_row_i[w].writing)) begin
              tag_wdata_o[w] = '0;
            end
          end
          if (s3_op_i.failed || ((spare_i.dirty == '0) && !spare_i.writing)) begin
            spare_next_o.valid = 1'b0;
          end
        end

        OpRefill: begin
          if (mshr_match_i) begin
            refill_alloc_o = 1'b1;
            refill_idx_o   = mshr_match_idx_i;
          end else if ((hit_i && entry_unknown_i) || (spare_i.hit && spare_i.unknown[s3_idx]) ||
                       (!hit_i && !spare_i.hit && slot_i.line_incomplete)) begin
            refill_alloc_o = 1'b1;
            mshr_alloc_o   = 1'b1;
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end
        end

        OpZero: begin
          if (hit_i) begin
            tag_we_o               = 1'b1;
            tag_wdata_o[hit_way_i] = '0;
          end
          if (spare_i.hit) begin
            spare_next_o.valid = 1'b0;
          end
          slot_act_o.clear      = 1'b1;
          slot_act_o.clear_mask = '1;
          mq_push_o             = 1'b1;
          mq_data_o.we          = 1'b1;
          mq_data_o.addr        = line_addr(stt_base_i, s3_line);
          s4_next_valid_o       = 1'b1;
          s4_next_o.kind        = OutZero;
        end

        // A failed write marks its entries dirty again. The third failure in a row poisons them,
        // so later reads fail instead of returning the older entry that DRAM still holds. Only
        // newly poisoned entries are reported.
        OpBresp: begin
          // the id of a B response tells whether it answers a slot write
          if (s3_op_i.id[0]) begin
            slot_act_o.bresp = 1'b1;
            give_up_o = slot_i.give_up;
          end else if (hit_i && hit_writing_i) begin
            tag_we_o = 1'b1;
            tag_wdata_o[hit_way_i].writing = 1'b0;
            tag_wdata_o[hit_way_i].fails = '0;
            if (s3_op_i.failed) begin
              tag_wdata_o[hit_way_i].dirty = hit_dirty_i | bresp_mask;
              if (hit_fails_i >= 2'(WriteTries - 1)) begin
                tag_wdata_o[hit_way_i].fails = 2'(WriteTries - 1);
                tag_wdata_o[hit_way_i].lost  = hit_lost_i | bresp_mask;
                give_up_o                    = (bresp_mask & ~hit_lost_i) != '0;
              end else begin
                tag_wdata_o[hit_way_i].fails = hit_fails_i + 1'b1;
              end
            end
          end else if (spare_i.hit && spare_i.writing) begin
            spare_next_o.writing = 1'b0;
            spare_next_o.fails   = '0;
            if (s3_op_i.failed) begin
              spare_next_o.dirty = spare_i.dirty | bresp_mask;
              if (spare_i.fails >= 2'(WriteTries - 1)) begin
                spare_next_o.fails = 2'(WriteTries - 1);
                spare_next_o.lost  = spare_i.lost | bresp_mask;
                give_up_o          = (bresp_mask & ~spare_i.lost) != '0;
              end else begin
                spare_next_o.fails = spare_i.fails + 1'b1;
              end
            end
          end else if (s3_op_i.failed && (bresp_mask != '0)) begin
            // a bypass write that found no slot, in the fatal state
            give_up_o = 1'b1;
          end
        end

        default: ;
      endcase
    end

    // a slot holds the newest copy of its entries, and the fatal state fails every read
    if (s3_valid_i && (s3_op_i.kind == OpRead) && (s4_next_o.kind == OutRsp) && slot_i.held) begin
      s4_next_o.bypass = 1'b1;
      s4_next_o.err    = 1'b0;
      s4_next_o.poison = EntriesPerLine'(slot_i.held_poison) << s3_idx;
    end
    if (fatal_q && (s4_next_o.kind == OutRsp)) begin
      s4_next_o.err = 1'b1;
    end

    if (install_write_o) begin
      data_req_o  = install_mask;
      data_we_o   = 1'b1;
      data_addr_o = {s3_set, fill_way_o};
    end
  end

  logic unused_bits;
  assign unused_bits = ^{spare_i.incomplete, slot_i.match_slot, slot_i.refill_found,
                         slot_i.refill_slot, slot_i.refill_line, slot_i.refill_more};

`ifndef SYNTHESIS
  cp_slot_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_i && (s3_op_i.kind == OpInstall) && slot_act_o.clear && (slot_i.line_held != '0));
  cp_slot_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_i && (s3_op_i.kind == OpRefill) && mshr_alloc_o && !hit_i && !spare_i.hit);
`endif

endmodule
