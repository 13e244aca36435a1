// Code window and overlay bits of the next pass, fetched from the code RAM
//
// The window holds 256 consecutive chips from the base chip on, wrapping at
// the code length, so a tap finds its chip with a relative index. It is built
// from three RAM words: the word of the base, the one after it, and word 0 for
// the part past the wrap. The overlay bits for the epoch before, at and after
// the pass start are fetched one word each once their positions are reduced.
module grd_code_window
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  logic                                            i_bank,
    input  logic         [CODE_SLOT_W-1:0]                  i_code_slot,
    input  logic         [ CODE_LEN_W-1:0]                  i_len,
    input  logic         [     CHIP_W-1:0]                  i_base,
    input  logic         [  OVL_IDX_W-1:0]                  i_ovl_idx,
    input  logic         [            1:0]                  i_ovl_en,
    input  logic         [            1:0][CODE_SLOT_W-1:0] i_ovl_slot,
    input  logic         [ CODE_LEN_W-1:0]                  i_ovl_len,
    input  logic         [            1:0][  OVL_IDX_W-1:0] i_ovl_offset,
    output logic                                            o_busy,
    output logic                                            o_done,
    output eng_window_t  [            1:0]                  o_window,
    output code_rd_req_t                                    o_code_req,
    input  logic                                            i_code_gnt,
    input  code_rd_rsp_t                                    i_code_rsp
);

  localparam int FETCHES = 3 + 2 * OVL_PICKS;
  localparam int FETCH_W = $clog2(FETCHES + 1);
  localparam int REM_W = CODE_LEN_W;
  localparam int REM_STEPS = REM_W;
  localparam int STEP_W = $clog2(REM_STEPS + 1);

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_FETCH,
    WIN_SHIFT,
    WIN_MERGE
  } win_state_e;

  win_state_e                                    state_r;
  logic                                          bank_r;
  logic       [CODE_SLOT_W-1:0]                  slot_r;
  logic       [ CODE_LEN_W-1:0]                  len_r;
  logic       [     CHIP_W-1:0]                  base_r;
  logic       [            1:0]                  ovl_en_r;
  logic       [            1:0][CODE_SLOT_W-1:0] ovl_slot_r;
  logic       [ CODE_LEN_W-1:0]                  ovl_len_r;

  // Overlay pick of a fetch: entries 3 to 5 are the old configuration, 6 to 8 the new
  function automatic logic [1:0] pick_of(logic [FETCH_W-1:0] index);
    case (index)
      FETCH_W'(3), FETCH_W'(6): return 2'd0;
      FETCH_W'(4), FETCH_W'(7): return 2'd1;
      default:                  return 2'd2;
    endcase
  endfunction

  // Overlay position reduction
  logic        [               1:0][    REM_W-1:0]                numer_r;
  logic        [               1:0][    REM_W-1:0]                rem_r;
  logic        [        STEP_W-1:0]                               step_r;
  logic                                                           rem_done;
  logic        [               1:0][    REM_W-1:0]                rem_shift;
  logic        [               1:0][OVL_PICKS-1:0][OVL_IDX_W-1:0] ovl_pos;

  // Fetch sequence
  logic        [       FETCH_W-1:0]                               fetch_r;
  logic                                                           fetch_cfg;
  logic        [     OVL_IDX_W-9:0]                               fetch_word;
  logic        [               7:0]                               tag_bit;
  logic                                                           tag_cfg;
  logic        [               1:0]                               tag_pick;
  logic                                                           fetch_enabled;
  logic                                                           fetch_ready;
  logic        [   CODE_ADDR_W-1:0]                               fetch_addr;
  logic                                                           tag1_valid_r;
  logic        [       FETCH_W-1:0]                               tag1_r;
  logic                                                           tag2_valid_r;
  logic        [       FETCH_W-1:0]                               tag2_r;
  logic        [CODE_WORD_BITS-1:0]                               word_a_r;
  logic        [CODE_WORD_BITS-1:0]                               word_b_r;
  logic        [CODE_WORD_BITS-1:0]                               word_0_r;
  logic        [               1:0][OVL_PICKS-1:0]                ovl_bit_r;
  logic                                                           fetched;

  // Assembly
  logic        [   WINDOW_BITS-1:0]                               shifted_r;
  logic        [    CODE_LEN_W-1:0]                               room_r;
  logic        [   WINDOW_BITS-1:0]                               merged;
  eng_window_t [               1:0]                               window_r;

  // Overlay positions (offset + index) mod length, one restoring step per cycle
  assign rem_done = step_r == STEP_W'(REM_STEPS);

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [REM_W:0] trial;
      trial = {rem_r[c], numer_r[c][REM_W-1]};
      rem_shift[c] = trial >= {1'b0, ovl_len_r} ? REM_W'(trial - {1'b0, ovl_len_r}) :
          trial[REM_W-1:0];
      if (ovl_len_r == '0) begin
        rem_shift[c] = '0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [OVL_IDX_W-1:0] here;
      here          = rem_r[c][OVL_IDX_W-1:0];
      ovl_pos[c][1] = here;
      ovl_pos[c][0] = here == '0 ? OVL_IDX_W'(ovl_len_r - 1'b1) : here - 1'b1;
      ovl_pos[c][2] = CODE_LEN_W'(here) + 1'b1 >= ovl_len_r ? '0 : here + 1'b1;
    end
  end

  // Bit of an overlay response in its word
  always_comb begin
    case (tag2_r)
      FETCH_W'(3): tag_bit = ovl_pos[0][0][7:0];
      FETCH_W'(4): tag_bit = ovl_pos[0][1][7:0];
      FETCH_W'(5): tag_bit = ovl_pos[0][2][7:0];
      FETCH_W'(6): tag_bit = ovl_pos[1][0][7:0];
      FETCH_W'(7): tag_bit = ovl_pos[1][1][7:0];
      default: tag_bit = ovl_pos[1][2][7:0];
    endcase
  end

  // Fetch list: window words 0 to 2, then old and new overlay bits
  always_comb begin
    case (fetch_r)
      FETCH_W'(3): fetch_word = ovl_pos[0][0][OVL_IDX_W-1:8];
      FETCH_W'(4): fetch_word = ovl_pos[0][1][OVL_IDX_W-1:8];
      FETCH_W'(5): fetch_word = ovl_pos[0][2][OVL_IDX_W-1:8];
      FETCH_W'(6): fetch_word = ovl_pos[1][0][OVL_IDX_W-1:8];
      FETCH_W'(7): fetch_word = ovl_pos[1][1][OVL_IDX_W-1:8];
      default: fetch_word = ovl_pos[1][2][OVL_IDX_W-1:8];
    endcase
  end

  assign fetch_cfg = fetch_r >= FETCH_W'(3 + OVL_PICKS);
  assign tag_cfg   = tag2_r >= FETCH_W'(3 + OVL_PICKS);
  assign tag_pick  = pick_of(tag2_r);

  always_comb begin
    fetch_enabled = 1'b1;
    fetch_ready   = 1'b1;
    fetch_addr    = {slot_r, base_r[CHIP_W-1:8]};
    if (fetch_r == FETCH_W'(1)) begin
      fetch_addr = {slot_r, base_r[CHIP_W-1:8] + 1'b1};
    end else if (fetch_r == FETCH_W'(2)) begin
      fetch_addr = {slot_r, 6'd0};
    end else if (fetch_r >= FETCH_W'(3)) begin
      fetch_addr    = {ovl_slot_r[fetch_cfg], fetch_word};
      fetch_enabled = ovl_en_r[fetch_cfg];
      fetch_ready   = rem_done;
    end
  end

  assign o_code_req.valid = state_r == WIN_FETCH && fetch_r < FETCH_W'(FETCHES) &&
      fetch_enabled && fetch_ready;
  assign o_code_req.addr = fetch_addr;
  assign fetched = fetch_r == FETCH_W'(FETCHES) && !tag1_valid_r && !tag2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= WIN_IDLE;
      fetch_r      <= '0;
      step_r       <= '0;
      tag1_valid_r <= 1'b0;
      tag2_valid_r <= 1'b0;
    end else begin
      tag1_valid_r <= o_code_req.valid && i_code_gnt;
      tag2_valid_r <= tag1_valid_r;
      case (state_r)
        WIN_IDLE: begin
          if (i_start) begin
            state_r <= WIN_FETCH;
            fetch_r <= '0;
            step_r  <= '0;
          end
        end
        WIN_FETCH: begin
          if (!rem_done) begin
            step_r <= step_r + 1'b1;
          end
          if (fetch_r < FETCH_W'(FETCHES) &&
              ((o_code_req.valid && i_code_gnt) || (!fetch_enabled && fetch_ready))) begin
            fetch_r <= fetch_r + 1'b1;
          end
          if (fetched) begin
            state_r <= WIN_SHIFT;
          end
        end
        WIN_SHIFT: state_r <= WIN_MERGE;
        default:   state_r <= WIN_IDLE;
      endcase
    end
  end

  // Request parameters and the reduction
  always_ff @(posedge i_clk) begin
    if (state_r == WIN_IDLE && i_start) begin
      bank_r     <= i_bank;
      slot_r     <= i_code_slot;
      len_r      <= i_len;
      base_r     <= i_base;
      ovl_en_r   <= i_ovl_en;
      ovl_slot_r <= i_ovl_slot;
      ovl_len_r  <= i_ovl_len;
      for (int c = 0; c < 2; c++) begin
        numer_r[c] <= REM_W'(i_ovl_idx) + REM_W'(i_ovl_offset[c]);
        rem_r[c]   <= '0;
      end
    end else if (state_r == WIN_FETCH && !rem_done) begin
      for (int c = 0; c < 2; c++) begin
        rem_r[c]   <= rem_shift[c];
        numer_r[c] <= numer_r[c] << 1;
      end
    end
  end

  // Responses, in grant order
  always_ff @(posedge i_clk) begin
    tag1_r <= fetch_r;
    tag2_r <= tag1_r;
    if (tag2_valid_r) begin
      if (tag2_r == FETCH_W'(0)) begin
        word_a_r <= i_code_rsp.data;
      end else if (tag2_r == FETCH_W'(1)) begin
        word_b_r <= i_code_rsp.data;
      end else if (tag2_r == FETCH_W'(2)) begin
        word_0_r <= i_code_rsp.data;
      end else begin
        ovl_bit_r[tag_cfg][tag_pick] <= i_code_rsp.data[tag_bit];
      end
    end
    if (state_r == WIN_IDLE && i_start) begin
      ovl_bit_r <= '0;
    end
  end

  // Window assembly: chips from the base up to the wrap, then from chip 0
  always_ff @(posedge i_clk) begin
    if (state_r == WIN_SHIFT) begin
      shifted_r <= WINDOW_BITS'({word_b_r, word_a_r} >> base_r[7:0]);
      room_r    <= len_r - CODE_LEN_W'(base_r);
    end
  end

  always_comb begin
    merged = shifted_r;
    if (room_r < CODE_LEN_W'(WINDOW_BITS)) begin
      merged = (shifted_r & ~({WINDOW_BITS{1'b1}} << room_r[7:0])) | (word_0_r << room_r[7:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WIN_MERGE) begin
      window_r[bank_r].chips   <= merged;
      window_r[bank_r].ovl_old <= ovl_bit_r[0];
      window_r[bank_r].ovl_new <= ovl_bit_r[1];
    end
  end

  assign o_busy   = state_r != WIN_IDLE;
  assign o_done   = state_r == WIN_MERGE;
  assign o_window = window_r;

  // Fetch checks
  // verilog_format: off
  a_response_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag2_valid_r |-> i_code_rsp.valid)
    else $error("%m: code RAM word missing two cycles after its grant");
  a_request_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_code_req.valid && !i_code_gnt |=> o_code_req.valid && $stable(o_code_req.addr))
    else $error("%m: code request dropped before its grant");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == WIN_IDLE)
    else $error("%m: window started while busy");
  a_base_in_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == WIN_SHIFT |-> CODE_LEN_W'(base_r) < len_r)
    else $error("%m: window base past the code length");
  // verilog_format: on

endmodule
