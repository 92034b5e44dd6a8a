// Transpose buffer banks and their ownership
module ajg_tbuf (
    clk,
    rst_n,
    walk_band_start,
    walk_band_bank,
    walk_band_band,
    walk_req_valid,
    axr_req_ready,
    walk_req_bank,
    walk_req_len,
    walk_req_last,
    walk_req_hdr,
    walk_req_comp,
    mon_abort,
    mon_abort_band,
    mon_flush,
    cfg_ovl_en,
    tbw_wr_bank,
    tbw_wr_layer,
    tbw_wr_en,
    tbw_wr_addr,
    tbw_wr_data,
    tbw_beat_done,
    tbw_beat_bank,
    trd_rd_bank,
    trd_rd_en,
    trd_rd_addr,
    tbuf_rd_data,
    trd_bank_take,
    trd_bank_release,
    trd_bank,
    trd_ovl_rd_bank,
    trd_ovl_rd_en,
    trd_ovl_rd_addr,
    tbuf_ovl_rd_data,
    trd_ovl_bank_take,
    trd_ovl_bank_release,
    trd_ovl_bank,
    tbuf_bank_free,
    tbuf_bank_full,
    tbuf_ovl_bank_full,
    tbuf_band_done,
    tbuf_band_done_band
);

  `include "ajg_defs.vh"

  parameter MAX_LINE = 2160;
  parameter OVERLAY = 1;  // 0: no overlay RAMs and no overlay reader

  localparam SB_AW = $clog2(2 * MAX_LINE);
  localparam SB_DEPTH = 2 * MAX_LINE;
  localparam BANKS = 2;
  localparam [AJG_CNT_W-1:0] CNT_ZERO = {AJG_CNT_W{1'b0}};
  localparam HAS_OVERLAY = (OVERLAY != 0);

  input clk;
  input rst_n;
  input walk_band_start;
  input walk_band_bank;
  input [AJG_BAND_W-1:0] walk_band_band;
  input walk_req_valid;
  input axr_req_ready;
  input walk_req_bank;
  input [AJG_LEN_W-1:0] walk_req_len;
  input walk_req_last;
  input walk_req_hdr;  // header read, no scatter beats
  input walk_req_comp;  // compressed block, always 8 scatter beats
  input mon_abort;
  input [AJG_BAND_W-1:0] mon_abort_band;
  input mon_flush;
  input cfg_ovl_en;
  input tbw_wr_bank;
  input tbw_wr_layer;
  input [AJG_SUBBANKS-1:0] tbw_wr_en;
  input [AJG_SUBBANKS*SB_AW-1:0] tbw_wr_addr;
  input [AJG_SUBBANKS*AJG_WORD_W-1:0] tbw_wr_data;
  input tbw_beat_done;
  input tbw_beat_bank;
  input trd_rd_bank;
  input [AJG_SUBBANKS-1:0] trd_rd_en;
  input [AJG_SUBBANKS*SB_AW-1:0] trd_rd_addr;
  output [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_rd_data;
  input trd_bank_take;
  input trd_bank_release;
  input trd_bank;
  input trd_ovl_rd_bank;
  input [AJG_SUBBANKS-1:0] trd_ovl_rd_en;
  input [AJG_SUBBANKS*SB_AW-1:0] trd_ovl_rd_addr;
  output [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ovl_rd_data;
  input trd_ovl_bank_take;
  input trd_ovl_bank_release;
  input trd_ovl_bank;
  output [1:0] tbuf_bank_free;
  output [1:0] tbuf_bank_full;
  output [1:0] tbuf_ovl_bank_full;
  output tbuf_band_done;
  output [AJG_BAND_W-1:0] tbuf_band_done_band;

  // BANK STATE
  reg [1:0] tbuf_state_q[0:BANKS-1];
  reg [AJG_CNT_W-1:0] tbuf_count_q[0:BANKS-1];
  reg [BANKS-1:0] tbuf_issued_q;
  reg [BANKS-1:0] tbuf_drain_q;
  reg [AJG_BAND_W-1:0] tbuf_band_q[0:BANKS-1];
  reg tbuf_band_done_q;
  reg [AJG_BAND_W-1:0] tbuf_band_done_band_q;

  // OVERLAY READER STATE
  reg [BANKS-1:0] tbuf_ovl_owed_q;  // the overlay reader has yet to finish the band
  reg [BANKS-1:0] tbuf_ovl_taken_q;  // the overlay reader holds the bank
  reg [BANKS-1:0] tbuf_base_done_q;  // released by the base reader, waiting for the overlay

  // RAM STAGE
  reg tbuf_wr_bank_s1;
  reg tbuf_wr_layer_s1;
  reg [AJG_SUBBANKS-1:0] tbuf_wr_en_s1;
  reg [AJG_SUBBANKS*SB_AW-1:0] tbuf_wr_addr_s1;
  reg [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_wr_data_s1;
  reg tbuf_rd_bank_s1;
  reg [AJG_SUBBANKS-1:0] tbuf_rd_en_s1;
  reg [AJG_SUBBANKS*SB_AW-1:0] tbuf_rd_addr_s1;
  reg tbuf_rd_bank_s2;
  reg tbuf_ovl_rd_bank_s1;
  reg [AJG_SUBBANKS-1:0] tbuf_ovl_rd_en_s1;

  // A header read belongs to no bank. A compressed block always reaches the scatter as 8 beats,
  // whatever its coded length.
  localparam [AJG_CNT_W-1:0] BLOCK_BEATS = AJG_BLOCK_BEATS;

  wire tbuf_req_take = walk_req_valid && axr_req_ready && !walk_req_hdr;
  wire [AJG_CNT_W-1:0] tbuf_req_beats = walk_req_comp ? BLOCK_BEATS :
      {{(AJG_CNT_W - AJG_LEN_W) {1'b0}}, walk_req_len} + 1'b1;
  wire tbuf_start_abort = mon_abort && (walk_band_band >= mon_abort_band);

  wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ram_rdata[0:BANKS-1];
  wire [BANKS-1:0] tbuf_fill_done;  // a FILL bank completes its band

  // BANK CONTROL
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire start_hit = walk_band_start && (walk_band_bank == b);
      wire req_hit = tbuf_req_take && (walk_req_bank == b);
      wire done_hit = tbw_beat_done && (tbw_beat_bank == b);
      wire take_hit = trd_bank_take && (trd_bank == b);
      wire release_hit = trd_bank_release && (trd_bank == b);
      wire ovl_take_hit = HAS_OVERLAY && trd_ovl_bank_take && (trd_ovl_bank == b);
      wire ovl_release_hit = HAS_OVERLAY && trd_ovl_bank_release && (trd_ovl_bank == b);
      wire count_zero = (tbuf_count_q[b] == CNT_ZERO);
      wire aborted = mon_abort && (tbuf_band_q[b] >= mon_abort_band);
      wire draining = tbuf_drain_q[b] || mon_flush || (aborted && !tbuf_issued_q[b]);

      // A READ bank is done with once the base reader has released it and the
      // overlay reader has released it or owes it nothing.
      wire ovl_done = !tbuf_ovl_owed_q[b] || ovl_release_hit;
      wire base_done = tbuf_base_done_q[b] || release_hit;

      wire [AJG_CNT_W-1:0] count_base = start_hit ? CNT_ZERO : tbuf_count_q[b];
      wire [AJG_CNT_W-1:0] count_up = req_hit ? tbuf_req_beats : CNT_ZERO;
      wire [AJG_CNT_W-1:0] count_next = count_base + count_up - {{(AJG_CNT_W - 1) {1'b0}}, done_hit};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbuf_count_q[b] <= CNT_ZERO;
        end else begin
          tbuf_count_q[b] <= count_next;
        end
      end

      // After a failure the walker issues no more requests for the failing
      // band and later ones, so such a band not fully issued drains back to
      // FREE. An earlier band, or a fully issued one, still completes,
      // because the bands ahead of the failing one must reach the display.
      // The flush, which starts once the fill is on screen, drains every
      // band left and frees the banks of complete ones.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbuf_state_q[b]  <= AJG_BANK_FREE;
          tbuf_issued_q[b] <= 1'b0;
          tbuf_drain_q[b]  <= 1'b0;
          tbuf_band_q[b]   <= {AJG_BAND_W{1'b0}};
        end else begin
          case (tbuf_state_q[b])
            AJG_BANK_FREE: begin
              if (start_hit) begin
                tbuf_state_q[b]  <= AJG_BANK_FILL;
                tbuf_issued_q[b] <= req_hit && walk_req_last;
                tbuf_drain_q[b]  <= tbuf_start_abort || mon_flush;
                tbuf_band_q[b]   <= walk_band_band;
              end
            end
            AJG_BANK_FILL: begin
              if (req_hit && walk_req_last) begin
                tbuf_issued_q[b] <= 1'b1;
              end
              if (draining) begin
                if (count_zero && !req_hit) begin
                  tbuf_state_q[b] <= AJG_BANK_FREE;
                  tbuf_drain_q[b] <= 1'b0;
                end else begin
                  tbuf_drain_q[b] <= 1'b1;
                end
              end else if (tbuf_issued_q[b] && count_zero) begin
                tbuf_state_q[b] <= AJG_BANK_FULL;
              end
            end
            AJG_BANK_FULL: begin
              if (mon_flush) begin
                tbuf_state_q[b] <= AJG_BANK_FREE;
              end else if (take_hit) begin
                tbuf_state_q[b] <= AJG_BANK_READ;
              end
            end
            default: begin
              if (mon_flush || (base_done && ovl_done)) begin
                tbuf_state_q[b] <= AJG_BANK_FREE;
              end
            end
          endcase
        end
      end

      // The overlay reader owes a read of every band that completes while the
      // overlay is enabled, whether or not the band holds overlay pixels.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbuf_ovl_owed_q[b]  <= 1'b0;
          tbuf_ovl_taken_q[b] <= 1'b0;
          tbuf_base_done_q[b] <= 1'b0;
        end else begin
          if (mon_flush || ovl_release_hit) begin
            tbuf_ovl_owed_q[b] <= 1'b0;
          end else if (tbuf_fill_done[b]) begin
            tbuf_ovl_owed_q[b] <= HAS_OVERLAY && cfg_ovl_en;
          end

          if (mon_flush || ovl_release_hit) begin
            tbuf_ovl_taken_q[b] <= 1'b0;
          end else if (ovl_take_hit && tbuf_ovl_owed_q[b]) begin
            tbuf_ovl_taken_q[b] <= 1'b1;
          end

          if (mon_flush || (tbuf_state_q[b] != AJG_BANK_READ) || ovl_done) begin
            tbuf_base_done_q[b] <= 1'b0;
          end else if (release_hit) begin
            tbuf_base_done_q[b] <= 1'b1;
          end
        end
      end

      assign tbuf_fill_done[b] = (tbuf_state_q[b] == AJG_BANK_FILL) && tbuf_issued_q[b] &&
          count_zero && !tbuf_drain_q[b] && !mon_flush;
      assign tbuf_bank_free[b] = (tbuf_state_q[b] == AJG_BANK_FREE);
      assign tbuf_bank_full[b] = (tbuf_state_q[b] == AJG_BANK_FULL);
      assign tbuf_ovl_bank_full[b] = tbuf_ovl_owed_q[b] && !tbuf_ovl_taken_q[b];
    end
  endgenerate

  // BAND COMPLETION
  // tbw retires one beat a cycle, so at most one bank completes a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_band_done_q      <= 1'b0;
      tbuf_band_done_band_q <= {AJG_BAND_W{1'b0}};
    end else begin
      tbuf_band_done_q <= tbuf_fill_done[0] || tbuf_fill_done[1];
      if (tbuf_fill_done[0] || tbuf_fill_done[1]) begin
        tbuf_band_done_band_q <= tbuf_fill_done[0] ? tbuf_band_q[0] : tbuf_band_q[1];
      end
    end
  end

  assign tbuf_band_done = tbuf_band_done_q;
  assign tbuf_band_done_band = tbuf_band_done_band_q;

  // PORT REGISTERS
  // Ownership is applied here: a write reaches only a FILL bank, a base
  // read only a READ bank that the base reader still holds, and an overlay
  // read only a bank that the overlay reader holds, judged in the cycle the
  // request is presented.
  wire tbuf_wr_owned = (tbuf_state_q[tbw_wr_bank] == AJG_BANK_FILL);
  wire tbuf_rd_owned = (tbuf_state_q[trd_rd_bank] == AJG_BANK_READ) &&
      !tbuf_base_done_q[trd_rd_bank];
  wire tbuf_ovl_rd_owned = tbuf_ovl_taken_q[trd_ovl_rd_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_wr_en_s1       <= {AJG_SUBBANKS{1'b0}};
      tbuf_wr_bank_s1     <= 1'b0;
      tbuf_wr_layer_s1    <= 1'b0;
      tbuf_rd_en_s1       <= {AJG_SUBBANKS{1'b0}};
      tbuf_rd_bank_s1     <= 1'b0;
      tbuf_rd_bank_s2     <= 1'b0;
      tbuf_ovl_rd_en_s1   <= {AJG_SUBBANKS{1'b0}};
      tbuf_ovl_rd_bank_s1 <= 1'b0;
    end else begin
      tbuf_wr_en_s1       <= tbw_wr_en & {AJG_SUBBANKS{tbuf_wr_owned}};
      tbuf_wr_bank_s1     <= tbw_wr_bank;
      tbuf_wr_layer_s1    <= HAS_OVERLAY && tbw_wr_layer;
      tbuf_rd_en_s1       <= trd_rd_en & {AJG_SUBBANKS{tbuf_rd_owned}};
      tbuf_rd_bank_s1     <= trd_rd_bank;
      tbuf_rd_bank_s2     <= tbuf_rd_bank_s1;
      tbuf_ovl_rd_en_s1   <= trd_ovl_rd_en & {AJG_SUBBANKS{tbuf_ovl_rd_owned}};
      tbuf_ovl_rd_bank_s1 <= trd_ovl_rd_bank;
    end
  end

  always @(posedge clk) begin
    tbuf_wr_addr_s1 <= tbw_wr_addr;
    tbuf_wr_data_s1 <= tbw_wr_data;
    tbuf_rd_addr_s1 <= trd_rd_addr;
  end

  // SUB-BANK RAMS
  genvar s;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_ram_bank
      for (s = 0; s < AJG_SUBBANKS; s = s + 1) begin : g_sub
        wire wr_hit = tbuf_wr_en_s1[s] && (tbuf_wr_bank_s1 == b) && !tbuf_wr_layer_s1;
        wire rd_hit = tbuf_rd_en_s1[s] && (tbuf_rd_bank_s1 == b);
        wire [SB_AW-1:0] ram_addr = wr_hit ? tbuf_wr_addr_s1[s*SB_AW+:SB_AW] :
            tbuf_rd_addr_s1[s*SB_AW+:SB_AW];

        ajg_ram_sp #(
            .DEPTH(SB_DEPTH),
            .WIDTH(AJG_WORD_W)
        ) u_ram (
            .clk  (clk),
            .ce   (wr_hit || rd_hit),
            .we   (wr_hit),
            .addr (ram_addr),
            .wdata(tbuf_wr_data_s1[s*AJG_WORD_W+:AJG_WORD_W]),
            .rdata(tbuf_ram_rdata[b][s*AJG_WORD_W+:AJG_WORD_W])
        );
      end
    end
  endgenerate

  // READ DATA
  assign tbuf_rd_data = tbuf_rd_bank_s2 ? tbuf_ram_rdata[1] : tbuf_ram_rdata[0];

  // OVERLAY RAMS
  // A second set of sub-banks per bank, with the same size and addressing,
  // written by overlay beats and read by the overlay reader.
  generate
    if (OVERLAY != 0) begin : g_ovl
      reg [AJG_SUBBANKS*SB_AW-1:0] tbuf_ovl_rd_addr_s1;
      reg tbuf_ovl_rd_bank_s2;
      wire [AJG_SUBBANKS*AJG_WORD_W-1:0] tbuf_ovl_ram_rdata[0:BANKS-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbuf_ovl_rd_bank_s2 <= 1'b0;
        end else begin
          tbuf_ovl_rd_bank_s2 <= tbuf_ovl_rd_bank_s1;
        end
      end

      always @(posedge clk) begin
        tbuf_ovl_rd_addr_s1 <= trd_ovl_rd_addr;
      end

      for (b = 0; b < BANKS; b = b + 1) begin : g_ram_bank
        for (s = 0; s < AJG_SUBBANKS; s = s + 1) begin : g_sub
          wire wr_hit = tbuf_wr_en_s1[s] && (tbuf_wr_bank_s1 == b) && tbuf_wr_layer_s1;
          wire rd_hit = tbuf_ovl_rd_en_s1[s] && (tbuf_ovl_rd_bank_s1 == b);
          wire [SB_AW-1:0] ram_addr = wr_hit ? tbuf_wr_addr_s1[s*SB_AW+:SB_AW] :
              tbuf_ovl_rd_addr_s1[s*SB_AW+:SB_AW];

          ajg_ram_sp #(
              .DEPTH(SB_DEPTH),
              .WIDTH(AJG_WORD_W)
          ) u_ram (
              .clk  (clk),
              .ce   (wr_hit || rd_hit),
              .we   (wr_hit),
              .addr (ram_addr),
              .wdata(tbuf_wr_data_s1[s*AJG_WORD_W+:AJG_WORD_W]),
              .rdata(tbuf_ovl_ram_rdata[b][s*AJG_WORD_W+:AJG_WORD_W])
          );
        end
      end

      assign tbuf_ovl_rd_data = tbuf_ovl_rd_bank_s2 ? tbuf_ovl_ram_rdata[1] : tbuf_ovl_ram_rdata[0];
    end else begin : g_no_ovl
      wire unused_ovl = ^{tbuf_ovl_rd_bank_s1, tbuf_ovl_rd_en_s1, trd_ovl_rd_addr};

      assign tbuf_ovl_rd_data = {(AJG_SUBBANKS * AJG_WORD_W) {1'b0}};
    end
  endgenerate

endmodule
