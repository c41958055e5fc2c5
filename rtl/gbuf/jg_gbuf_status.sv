module jg_gbuf_status
  import jg_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      rd_hit_i,
    input  logic                      wr_hit_i,
    input  logic                      rd_err_i,
    input  jg_granule_t               rd_granule_i,
    input  logic                      wb_fire_i,
    input  logic                      busy_i,
    input  logic         [GbufIdxW:0] dirty_count_i,
    output logic         [GbufIdxW:0] dirty_count_o,
    output logic                      busy_o,
    output jg_stat_evt_t              stat_o,
    output logic                      err_valid_o,
    output jg_err_t                   err_o
);

  localparam int unsigned HitPendW = 6;

  logic                       hit_pending;
  logic        [HitPendW-1:0] hit_count_q;
  logic        [         1:0] hit_add;
  logic                       err_rd_q;
  jg_granule_t                err_rd_granule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_count_o <= '0;
      busy_o        <= 1'b0;
    end else begin
      dirty_count_o <= dirty_count_i;
      busy_o        <= busy_i;
    end
  end

  // two hits in one cycle are counted out one per cycle
  assign hit_add    = 2'(rd_hit_i) + 2'(wr_hit_i);
  assign hit_pending = (hit_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count_q <= '0;
    end else if (hit_count_q >= HitPendW'((1 << HitPendW) - 2)) begin
      hit_count_q <= hit_count_q - 1'b1;
    end else begin
      hit_count_q <= hit_count_q + HitPendW'(hit_add) - HitPendW'(hit_pending);
    end
  end

  // A read refused because its entry is poisoned is captured as it is, and the event leaves a
  // cycle later. A failed fill is recorded by the unit that answered it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rd_q <= 1'b0;
    end else begin
      err_rd_q <= rd_err_i;
    end
  end

  always_ff @(posedge clk_i) begin
    err_rd_granule_q <= rd_granule_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      stat_o      <= '0;
    end else begin
      err_valid_o <= err_rd_q;
      if (err_rd_q) begin
        err_o.code <= ErrPoisonRead;
        err_o.addr <= (DramAddrW + 1)'({err_rd_granule_q, 10'b0});
      end
      stat_o           <= '0;
      stat_o.gbuf_hit  <= hit_pending;
      stat_o.writeback <= wb_fire_i;
    end
  end

endmodule
