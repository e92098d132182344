// Proof harness of the segment buffer: one watched segment of a symbolic track and bit
module rft_fv_segbuf #(
    parameter int TRACKS_PER_LANE = 2
) (
    input logic        clk,
    input logic        reset_request,
    input logic        ppp_valid,
    input logic [ 1:0] ppp_track,
    input logic        ppp_bit,
    input logic [ 3:0] ppp_rel,
    input logic [ 3:0] ppp_flags,
    input logic [ 5:0] ppp_bitpos,
    input logic [11:0] ppp_row,
    input logic [ 2:0] ppp_seg_flags,
    input logic [ 1:0] ppp_parity,
    input logic        seg_rd_req,
    input logic [ 1:0] seg_rd_track,
    input logic [ 2:0] seg_rd_beat,
    input logic        seg_pop,
    input logic [ 1:0] seg_pop_track,
    input logic [ 1:0] watch_track,
    input logic [ 5:0] watch_pos,
    input logic        watch_start
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int RING_SEGS = 6;
  localparam int SEG_BEATS = 5;
  localparam int ADDR_W = $clog2(TPL * RING_SEGS * SEG_BEATS);

  logic              started = 1'b0;
  logic              rst_n;
  logic [      63:0] seg_rd_data;
  logic [ TPL*3-1:0] seg_count;
  logic [TPL*12-1:0] seg_head_row;
  logic [ TPL*9-1:0] seg_head_meta;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_segbuf #(
      .TRACKS_PER_LANE(TPL)
  ) u_segbuf (
      .clk(clk),
      .rst_n(rst_n),
      .ppp_valid(ppp_valid),
      .ppp_track(ppp_track),
      .ppp_bit(ppp_bit),
      .ppp_rel(ppp_rel),
      .ppp_flags(ppp_flags),
      .ppp_bitpos(ppp_bitpos),
      .ppp_row(ppp_row),
      .ppp_seg_flags(ppp_seg_flags),
      .ppp_parity(ppp_parity),
      .seg_rd_req(seg_rd_req),
      .seg_rd_track(seg_rd_track),
      .seg_rd_beat(seg_rd_beat),
      .seg_rd_data(seg_rd_data),
      .seg_pop(seg_pop),
      .seg_pop_track(seg_pop_track),
      .seg_count(seg_count),
      .seg_head_row(seg_head_row),
      .seg_head_meta(seg_head_meta)
  );

  function automatic logic [ADDR_W-1:0] ring_addr(input logic [1:0] track, input logic [2:0] slot,
                                                  input logic [2:0] beat);
    return ADDR_W'(track * RING_SEGS * SEG_BEATS + slot * SEG_BEATS + beat);
  endfunction

  function automatic logic [2:0] slot_after(input logic [2:0] slot, input logic [2:0] steps);
    return 3'((int'(slot) + int'(steps)) % RING_SEGS);
  endfunction

  // input rules: slot-locked words, a fixed watch, codeword bits of the
  // watched track in order from bit 0
  logic [1:0] fv_prev_slot;
  logic [1:0] fv_track;
  logic [5:0] fv_pos;
  logic       fv_seen;
  logic [5:0] fv_last;
  logic       fv_word;

  always_ff @(posedge clk) begin
    fv_prev_slot <= ppp_track;
    fv_track <= watch_track;
    fv_pos <= watch_pos;
  end

  assign fv_word = ppp_valid && ppp_track == fv_track;

  p_slot_locked :
  assume property (@(posedge clk) ppp_track == fv_prev_slot + 2'd1);
  p_watch_fixed :
  assume property (@(posedge clk) !started || (watch_track == fv_track && watch_pos == fv_pos));
  p_watch_track :
  assume property (@(posedge clk) 32'(watch_track) < TPL);
  p_bits_in_order :
  assume property (@(posedge clk) !fv_word || ppp_bitpos == 6'd0 ||
                   (fv_seen && ppp_bitpos == fv_last + 6'd1));

  // Model of the watched track's ring from the specification: a segment is
  // refused when the ring holds six at its first beat, counted five cycles
  // after its last word, and a pop of an empty ring is ignored.
  logic       fv_refused;
  logic [3:0] fv_seal_pipe;
  logic [2:0] fv_count;
  logic       fv_pop;
  logic       fv_seal;
  logic       fv_refused_now;

  assign fv_refused_now = ppp_bitpos == 6'd0 ? 1'b0 :
      ppp_bitpos == 6'd15 ? fv_count == 3'(RING_SEGS) : fv_refused;
  assign fv_pop = seg_pop && seg_pop_track == fv_track && fv_count != 3'd0;
  assign fv_seal = fv_word && ppp_bitpos == 6'd63 && !fv_refused_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_seen <= 1'b0;
      fv_last <= '0;
      fv_refused <= 1'b0;
      fv_seal_pipe <= '0;
      fv_count <= '0;
    end else begin
      if (fv_word) begin
        fv_seen <= 1'b1;
        fv_last <= ppp_bitpos;
        fv_refused <= fv_refused_now;
      end
      fv_seal_pipe <= {fv_seal_pipe[2:0], fv_seal};
      fv_count <= fv_count + {2'b00, fv_seal_pipe[3]} - {2'b00, fv_pop};
    end
  end

  // watched segment
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] FILL = 3'd1;
  localparam logic [2:0] SEALED = 3'd2;
  localparam logic [2:0] STORED = 3'd3;
  localparam logic [2:0] REFUSED = 3'd4;

  logic [       2:0] fv_state;
  logic              fv_bit;
  logic [       3:0] fv_rel;
  logic [       3:0] fv_erase;
  logic [      11:0] fv_row;
  logic [       8:0] fv_meta;
  logic [       2:0] fv_wait;
  logic [       2:0] fv_ahead;
  logic              fv_rel_done;
  logic [ADDR_W-1:0] fv_addr_rel;
  logic [ADDR_W-1:0] fv_addr_hard;
  logic [       2:0] fv_rel_beat;
  logic [       5:0] fv_rel_end;
  logic [       3:0] fv_erase_next;
  logic [       3:0] fv_rel_now;
  logic              fv_bit_now;

  assign fv_rel_beat = 3'(fv_pos[5:4]) + 3'd1;
  assign fv_rel_end = {fv_pos[5:4], 4'hF};
  assign fv_erase_next = fv_erase | ({3'b000, ppp_flags[0]} << ppp_bitpos[5:4]);
  assign fv_rel_now = ppp_bitpos == fv_pos ? ppp_rel : fv_rel;
  assign fv_bit_now = ppp_bitpos == fv_pos ? ppp_bit : fv_bit;

  // RAM port of the unit
  logic              fv_wr_en;
  logic [ADDR_W-1:0] fv_wr_addr;
  logic [      63:0] fv_wr_data;
  logic              fv_rd_en;
  logic [ADDR_W-1:0] fv_rd_addr;

  assign fv_wr_en   = u_segbuf.segbuf_ram_wr_en;
  assign fv_wr_addr = u_segbuf.segbuf_ram_wr_addr;
  assign fv_wr_data = u_segbuf.segbuf_ram_wr_data;
  assign fv_rd_en   = u_segbuf.segbuf_rd_en_q;
  assign fv_rd_addr = u_segbuf.segbuf_rd_addr_q;

  logic fv_rel_write;
  logic fv_hard_write;

  assign fv_rel_write  = fv_state == FILL && fv_word && ppp_bitpos == fv_rel_end && !fv_refused_now;
  assign fv_hard_write = fv_state == SEALED && fv_wait == 3'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_state <= IDLE;
      fv_bit <= 1'b0;
      fv_rel <= '0;
      fv_erase <= '0;
      fv_row <= '0;
      fv_meta <= '0;
      fv_wait <= '0;
      fv_ahead <= '0;
      fv_rel_done <= 1'b0;
      fv_addr_rel <= '0;
      fv_addr_hard <= '0;
    end else begin
      case (fv_state)
        IDLE: begin
          if (fv_word && ppp_bitpos == 6'd0 && watch_start) begin
            fv_state <= FILL;
            fv_erase <= {3'b000, ppp_flags[0]};
            fv_rel_done <= 1'b0;
            if (fv_pos == 6'd0) begin
              fv_bit <= ppp_bit;
              fv_rel <= ppp_rel;
            end
          end
        end
        FILL: begin
          if (fv_word) begin
            fv_erase <= fv_erase_next;
            fv_bit   <= fv_bit_now;
            fv_rel   <= fv_rel_now;
            if (ppp_bitpos == 6'd0) begin
              fv_state <= IDLE;
            end else if (ppp_bitpos == 6'd15 && fv_count == 3'(RING_SEGS)) begin
              fv_state <= REFUSED;
            end else if (ppp_bitpos == 6'd63) begin
              fv_state <= SEALED;
              fv_wait  <= '0;
              fv_row   <= ppp_row;
              fv_meta  <= {ppp_seg_flags, ppp_parity, ppp_seg_flags[2] ? 4'hF : fv_erase_next};
            end
            if (fv_rel_write) begin
              fv_rel_done <= 1'b1;
              fv_addr_rel <= fv_wr_addr;
            end
          end
        end
        SEALED: begin
          fv_wait <= fv_wait + 3'd1;
          if (fv_hard_write) begin
            fv_state <= STORED;
            fv_addr_hard <= fv_wr_addr;
            fv_ahead <= fv_count - {2'b00, fv_pop};
          end
        end
        STORED: begin
          if (fv_pop) begin
            if (fv_ahead == 3'd0) fv_state <= IDLE;
            else fv_ahead <= fv_ahead - 3'd1;
          end
        end
        default: begin
          if (fv_word && ppp_bitpos == 6'd0) fv_state <= IDLE;
        end
      endcase
    end
  end

  // a read of the watched beats while the segment is the oldest
  logic              fv_rd_check;
  logic [ADDR_W-1:0] fv_rd_expect;
  logic              fv_at_head;

  assign fv_at_head = fv_state == STORED && fv_ahead == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rd_check  <= 1'b0;
      fv_rd_expect <= '0;
    end else begin
      fv_rd_check <= fv_at_head && seg_rd_req && seg_rd_track == fv_track &&
          (seg_rd_beat == 3'd0 || seg_rd_beat == fv_rel_beat);
      fv_rd_expect <= seg_rd_beat == 3'd0 ? fv_addr_hard : fv_addr_rel;
    end
  end

  logic [2:0] fv_count_rtl;
  logic [2:0] fv_head_slot;
  logic [2:0] fv_watch_slot;

  assign fv_count_rtl = seg_count[fv_track*3+:3];
  assign fv_watch_slot = fv_state == STORED ? slot_after(
      u_segbuf.segbuf_rd_slot[fv_track], fv_ahead
  ) : u_segbuf.segbuf_wr_slot[fv_track];

  // nothing lost or duplicated: the count follows the model
  a_count :
  assert property (@(posedge clk) !rst_n || (fv_count_rtl == fv_count && fv_count <= 3'(RING_SEGS)));

  // the watched beats are written once, with the right data, in the track's ring
  a_rel_written :
  assert property (@(posedge clk) !rst_n || !fv_rel_write || (fv_wr_en && fv_wr_addr == ring_addr(
      fv_track, u_segbuf.segbuf_wr_slot[fv_track], fv_rel_beat
  ) && fv_wr_data[4*fv_pos[3:0]+:4] == fv_rel_now));
  a_hard_written :
  assert property (@(posedge clk) !rst_n || !fv_hard_write || (fv_wr_en && fv_wr_addr == ring_addr(
      fv_track, u_segbuf.segbuf_wr_slot[fv_track], 3'd0
  ) && fv_wr_data[fv_pos] == fv_bit));

  // never overwritten until popped
  a_rel_kept :
  assert property (@(posedge clk) !rst_n || !(fv_state inside {FILL, SEALED, STORED}) ||
                   !fv_rel_done || !fv_wr_en || fv_wr_addr != fv_addr_rel);
  a_hard_kept :
  assert property (@(posedge clk) !rst_n || fv_state != STORED || !fv_wr_en ||
                   fv_wr_addr != fv_addr_hard);

  // in order: it is the oldest exactly after the segments ahead are popped
  a_head :
  assert property (@(posedge clk) !rst_n || !fv_at_head || (fv_count != 3'd0 &&
                   seg_head_row[fv_track*12+:12] == fv_row &&
                   seg_head_meta[fv_track*9+:9] == fv_meta));
  a_read :
  assert property (@(posedge clk) !rst_n || !fv_rd_check || (fv_rd_en && fv_rd_addr == fv_rd_expect));

  // a refused segment writes nothing
  a_refused_silent :
  assert property (@(posedge clk) !rst_n || fv_state != REFUSED || !fv_wr_en || ppp_track != fv_track);

  // Induction helpers: the unit's pointers, pending flags and accumulators
  // hold what the model says.
  logic [ 1:0] fv_entry;
  logic [20:0] fv_info;

  assign fv_info = u_segbuf.segbuf_info[fv_track*RING_SEGS+fv_watch_slot];
  logic [63:0] fv_hard_entry;
  logic [59:0] fv_rel_entry;
  logic [ 3:0] fv_erase_entry;

  assign fv_entry = fv_track - ppp_track;

  always_comb begin
    case (fv_entry)
      2'd0: begin
        fv_hard_entry  = u_segbuf.segbuf_hard_s0;
        fv_rel_entry   = u_segbuf.segbuf_rel_s0;
        fv_erase_entry = u_segbuf.segbuf_erase_s0;
      end
      2'd1: begin
        fv_hard_entry  = u_segbuf.segbuf_hard_s1;
        fv_rel_entry   = u_segbuf.segbuf_rel_s1;
        fv_erase_entry = u_segbuf.segbuf_erase_s1;
      end
      2'd2: begin
        fv_hard_entry  = u_segbuf.segbuf_hard_s2;
        fv_rel_entry   = u_segbuf.segbuf_rel_s2;
        fv_erase_entry = u_segbuf.segbuf_erase_s2;
      end
      default: begin
        fv_hard_entry  = u_segbuf.segbuf_hard_s3;
        fv_rel_entry   = u_segbuf.segbuf_rel_s3;
        fv_erase_entry = u_segbuf.segbuf_erase_s3;
      end
    endcase
  end

  logic [5:0] fv_behind;
  assign fv_behind = fv_last - fv_pos;

  a_pointers :
  assert property (@(posedge clk) !rst_n || u_segbuf.segbuf_wr_slot[fv_track] == slot_after(
      u_segbuf.segbuf_rd_slot[fv_track], fv_count
  ) && u_segbuf.segbuf_rd_slot[fv_track] < 3'(RING_SEGS));
  a_pending :
  assert property (@(posedge clk) !rst_n || (u_segbuf.segbuf_pend_ring[fv_entry] == |fv_seal_pipe &&
                   u_segbuf.segbuf_refused_ring[fv_entry] == fv_refused));
  a_fill_open :
  assert property (@(posedge clk) !rst_n || fv_state != FILL ||
                   (fv_seen && fv_last != 6'd63 && !fv_refused && fv_erase == fv_erase_entry));
  a_fill_hard :
  assert property (@(posedge clk) !rst_n || !(fv_state == FILL || fv_state == SEALED) ||
                   fv_last < fv_pos || fv_hard_entry[6'd63-fv_behind] == fv_bit);
  a_fill_rel :
  assert property (@(posedge clk) !rst_n || fv_state != FILL || fv_last < fv_pos ||
                   fv_last >= fv_rel_end || fv_rel_entry[4*(6'd14-fv_behind)+:4] == fv_rel);
  // every ring's pointers stay in range, so no track writes outside its ring
  for (genvar track = 0; track < TPL; track++) begin : g_ring
    a_ring :
    assert property (@(posedge clk) !rst_n || (u_segbuf.segbuf_rd_slot[track] < 3'(RING_SEGS) &&
                     u_segbuf.segbuf_wr_slot[track] < 3'(RING_SEGS)));
  end

  a_state_legal :
  assert property (@(posedge clk) !rst_n || fv_state <= REFUSED);
  a_room :
  assert property (@(posedge clk) !rst_n || !fv_seen || fv_refused || fv_last < 6'd15 ||
                   (fv_last == 6'd63 && fv_seal_pipe == 4'b0000) || fv_count < 3'(RING_SEGS));
  a_seal_pending :
  assert property (@(posedge clk) !rst_n || fv_seal_pipe == 4'b0000 ||
                   ((fv_seal_pipe & (fv_seal_pipe - 4'd1)) == 4'b0000 && fv_seen &&
                    fv_last == 6'd63 && !fv_refused));
  a_fill_room :
  assert property (@(posedge clk) !rst_n || !(fv_state == FILL || fv_state == SEALED) ||
                   fv_last < 6'd15 || fv_count < 3'(RING_SEGS));
  a_fill_slot :
  assert property (@(posedge clk) !rst_n || !(fv_state == FILL || fv_state == SEALED) ||
                   !fv_rel_done || fv_addr_rel == ring_addr(
      fv_track, fv_watch_slot, fv_rel_beat
  ));
  a_fill_done :
  assert property (@(posedge clk) !rst_n || fv_state != FILL || fv_rel_done == (fv_last >= fv_rel_end));
  a_sealed :
  assert property (@(posedge clk) !rst_n || fv_state != SEALED || (fv_wait < 3'd4 &&
                   fv_seal_pipe == (4'b0001 << fv_wait) && fv_rel_done && fv_last == 6'd63 &&
                   fv_info == {fv_meta, fv_row}));
  a_stored :
  assert property (@(posedge clk) !rst_n || fv_state != STORED || (fv_ahead < fv_count &&
                   fv_addr_rel == ring_addr(
      fv_track, fv_watch_slot, fv_rel_beat
  ) && fv_addr_hard == ring_addr(
      fv_track, fv_watch_slot, 3'd0
  ) && fv_info == {fv_meta, fv_row}));
  a_refused_state :
  assert property (@(posedge clk) !rst_n || fv_state != REFUSED || fv_refused);
  a_refused_flag :
  assert property (@(posedge clk) !rst_n || !fv_refused || (fv_seen && fv_last >= 6'd15));

endmodule

// The ring RAM is left free: the proof follows the watched beats to their
// RAM addresses, and the wrapper's own checker covers the RAM.
module rft_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer FORCE_MACRO = 0
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);
endmodule
