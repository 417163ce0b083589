// =============================================================================
// asb_egress_align.sv : client bit placement into staging beats
// =============================================================================

module asb_egress_align
  import asb_pkg::*;
#(
  parameter  int SLOTS_STG  = 4,
  localparam int WORD_W     = 32,
  localparam int BEAT_WORDS = LINE_BITS / WORD_W,
  localparam int WORD_OFF_W = 6,
  localparam int SLOT_IDX_W = $clog2(SLOTS_STG)
) (
  input logic i_clk,

  // rows of one tick, descrambled
  input logic [MAX_ROWS_TICK-1:0]               i_valid,
  input logic [MAX_ROWS_TICK-1:0]               i_oh,
  input logic [MAX_ROWS_TICK-1:0][ROW_INFO-1:0] i_bits,
  input logic [   WORD_OFF_W-1:0]               i_off,
  input logic [   SLOT_IDX_W-1:0]               i_slot,

  // contribution per staging slot, three cycles later
  output logic [SLOTS_STG-1:0][BEAT_WORDS-1:0][WORD_W-1:0] o_slot_data,
  output logic [SLOTS_STG-1:0][BEAT_WORDS-1:0]             o_slot_wmask
);

  localparam int ROW_WORDS = ROW_INFO / WORD_W;  // 15
  localparam int OH_ROW_WORDS = (ROW_INFO - OH_PER_ROW) / WORD_W;  // 14
  localparam int TICK_WORDS = MAX_ROWS_TICK * ROW_WORDS;  // 45
  localparam int WIN_BEATS = 3;  // beats a tick can touch
  localparam int WIN_WORDS = WIN_BEATS * BEAT_WORDS;  // 120

  typedef logic [WORD_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Overhead removal
  // ---------------------------------------------------------------------------
  // Columns 30m and 30m+1 leave, and the other 28 of each group close up.
  function automatic logic [ROW_INFO-1:0] oh_compact(logic [ROW_INFO-1:0] bits);
    oh_compact = '0;
    for (int j = 0; j < ROW_INFO - OH_PER_ROW; j++) begin
      oh_compact[j] = bits[30 * (j / 28) + 2 + (j % 28)];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Concatenation of the rows of a tick
  // ---------------------------------------------------------------------------
  word_t [TICK_WORDS-1:0] stream_nxt;
  logic  [TICK_WORDS-1:0] stream_mask_nxt;
  word_t [TICK_WORDS-1:0] stream_r;
  logic  [TICK_WORDS-1:0] stream_mask_r;
  logic  [WORD_OFF_W-1:0] off_r;
  logic  [SLOT_IDX_W-1:0] slot_r;

  always_comb begin
    word_t [ROW_WORDS-1:0] row_words;
    logic  [ROW_WORDS-1:0] row_mask;
    int                    base;

    stream_nxt      = '0;
    stream_mask_nxt = '0;
    base            = 0;
    for (int r = 0; r < MAX_ROWS_TICK; r++) begin
      row_words = i_oh[r] ? oh_compact(i_bits[r]) : i_bits[r];
      row_mask  = i_oh[r] ? ROW_WORDS'((1 << OH_ROW_WORDS) - 1) : '1;
      if (i_valid[r]) begin
        for (int w = 0; w < ROW_WORDS; w++) begin
          if (row_mask[w]) begin
            stream_nxt[base + w]      = row_words[w];
            stream_mask_nxt[base + w] = 1'b1;
          end
        end
        base += i_oh[r] ? OH_ROW_WORDS : ROW_WORDS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stream_r      <= stream_nxt;
    stream_mask_r <= stream_mask_nxt;
    off_r         <= i_off;
    slot_r        <= i_slot;
  end

  // ---------------------------------------------------------------------------
  // Word shift into a three-beat window
  // ---------------------------------------------------------------------------
  word_t [ WIN_WORDS-1:0] win_r;
  logic  [ WIN_WORDS-1:0] win_mask_r;
  logic  [SLOT_IDX_W-1:0] win_slot_r;

  always_ff @(posedge i_clk) begin
    win_r      <= (WIN_WORDS * WORD_W)'(stream_r) << {off_r, 5'd0};
    win_mask_r <= WIN_WORDS'(stream_mask_r) << off_r;
    win_slot_r <= slot_r;
  end

  // ---------------------------------------------------------------------------
  // Rotation onto staging slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS_STG; s++) begin
      unique case (SLOT_IDX_W'(s) - win_slot_r)
        2'd0: begin
          o_slot_data[s]  <= win_r[0 +: BEAT_WORDS];
          o_slot_wmask[s] <= win_mask_r[0 +: BEAT_WORDS];
        end
        2'd1: begin
          o_slot_data[s]  <= win_r[BEAT_WORDS +: BEAT_WORDS];
          o_slot_wmask[s] <= win_mask_r[BEAT_WORDS +: BEAT_WORDS];
        end
        2'd2: begin
          o_slot_data[s]  <= win_r[2 * BEAT_WORDS +: BEAT_WORDS];
          o_slot_wmask[s] <= win_mask_r[2 * BEAT_WORDS +: BEAT_WORDS];
        end
        default: begin
          o_slot_data[s]  <= '0;
          o_slot_wmask[s] <= '0;
        end
      endcase
    end
  end

endmodule
