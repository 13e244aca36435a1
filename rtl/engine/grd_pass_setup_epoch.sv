// Pass setup epoch terms: closing epoch, commit vector and overlay picks
//
// We take the epoch that closes the open integration, the distance from the
// block's first sample to the commit tic in four parts, and the overlay index
// and slaved sub-chip term one epoch either side of the stored epoch. The
// commit vector follows from the distance in the fifth step.
module grd_pass_setup_epoch
  import grd_pkg::*;
  import grd_engine_pkg::*;
#(
    parameter int DIFF_PARTS = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [DIFF_PARTS+1:1] i_step,

    // Pass, from the first step on
    input logic [SMP_IDX_W-1:0] i_commit_tic,
    input logic [BLK_IDX_W-1:0] i_block,
    input logic [SUBCHIP_W-1:0] i_ext_epoch,

    // Bank as the first step leaves it
    input logic                    i_commit_valid,
    input logic [     EPOCH_W-1:0] i_dump_epoch,
    input logic [INT_EPOCHS_W-1:0] i_int_epochs,
    input logic [  CODE_LEN_W-1:0] i_len,
    input logic [       BOC_W-1:0] i_ratio_old,
    input logic [       BOC_W-1:0] i_ratio_new,
    input logic [   OVL_IDX_W-1:0] i_ovl_idx,
    input logic [  CODE_LEN_W-1:0] i_ovl_len,
    input logic [   OVL_IDX_W-1:0] i_align_res,

    output logic [  EPOCH_W-1:0]                o_due_epoch,
    output logic [    VEC_W-1:0]                o_commit_vec,
    output logic [OVL_PICKS-1:0][OVL_IDX_W-1:0] o_ovl_picks,
    output logic [OVL_PICKS-1:0]                o_align_match,
    output logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] o_sc_ext_old,
    output logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] o_sc_ext_new
);

  localparam int COUNT_LO = EPOCH_W / 2;
  localparam int DIFF_W = SMP_IDX_W / DIFF_PARTS;

  logic [DIFF_PARTS+1:1] step_r;
  assign step_r = i_step;

  // Epoch that closes the open integration
  logic [    COUNT_LO:0]             due_lo;
  logic [  COUNT_LO-1:0]             due_hi;
  logic                              due_carry_r;

  // Distance from the pass's first sample to the commit tic
  logic [DIFF_PARTS-1:0][DIFF_W-1:0] tic_part;
  logic [DIFF_PARTS-1:0][DIFF_W-1:0] base_part;
  logic [DIFF_PARTS-1:0][DIFF_W-1:0] diff_r;
  logic [DIFF_PARTS-1:0][  DIFF_W:0] diff_part;
  logic [DIFF_PARTS-1:0]             diff_borrow_r;
  logic [DIFF_PARTS-1:0]             diff_step;

  // Epoch term of the slaved subcarrier
  logic [ SUBCHIP_W-1:0]             ext_epoch_r;
  logic [ SUBCHIP_W-1:0]             ext_step_old_r;
  logic [ SUBCHIP_W-1:0]             ext_step_new_r;
  logic [ SUBCHIP_W-1:0]             ext_old_r;
  logic [ SUBCHIP_W-1:0]             ext_new_r;

  assign due_lo = {1'b0, i_dump_epoch[COUNT_LO-1:0]} + (COUNT_LO + 1)'(i_int_epochs);
  assign due_hi = i_dump_epoch[EPOCH_W-1:COUNT_LO] + COUNT_LO'(due_carry_r);

  // Commit distance: the tic index less the block's first sample, one part a
  // step from the first step on
  assign tic_part = i_commit_tic;
  assign base_part = {i_block, OFS_W'(0)};
  assign diff_step = step_r[DIFF_PARTS:1];

  always_comb begin
    diff_part[0] = {1'b0, tic_part[0]} - {1'b0, base_part[0]};
    for (int p = 1; p < DIFF_PARTS; p++) begin
      diff_part[p] = {1'b0, tic_part[p]} - {1'b0, base_part[p]} - (DIFF_W + 1)'(diff_borrow_r[p-1]);
    end
  end

  // Commit distance parts
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < DIFF_PARTS; p++) begin
      if (diff_step[p]) begin
        {diff_borrow_r[p], diff_r[p]} <= diff_part[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    case (1'b1)
      step_r[1]: begin
        ext_epoch_r <= i_ext_epoch;
      end

      // Closing epoch and overlay picks, low halves
      step_r[2]: begin
        logic [ OVL_IDX_W-1:0] ovl_start;
        logic [CODE_LEN_W-1:0] ovl_len;
        {due_carry_r, o_due_epoch[COUNT_LO-1:0]} <= due_lo;

        // Epoch step of the slaved sub-chip count, R LEN, for both ratios.
        // The code length stays the old one until the next pass.
        ext_step_old_r <= SUBCHIP_W'(i_ratio_old * i_len);
        ext_step_new_r <= SUBCHIP_W'(i_ratio_new * i_len);

        // Overlay indexes one epoch either side of the start. A commit keeps
        // the old overlay length until the next pass, so both configurations
        // count with it.
        ovl_start = i_ovl_idx;
        ovl_len   = i_ovl_len;
        if (ovl_len == '0) begin
          o_ovl_picks <= '0;
        end else begin
          o_ovl_picks[1] <= ovl_start;
          o_ovl_picks[0] <= ovl_start == '0 ? OVL_IDX_W'(ovl_len - 1'b1) : ovl_start - 1'b1;
          o_ovl_picks[2] <= CODE_LEN_W'(ovl_start) + 1'b1 >= ovl_len ? '0 : ovl_start + 1'b1;
        end
      end

      // High halves
      step_r[3]: begin
        o_due_epoch[EPOCH_W-1:COUNT_LO] <= due_hi;

        // Epoch term at the stored epoch
        ext_old_r <= SUBCHIP_W'(ext_epoch_r * ext_step_old_r);
        ext_new_r <= SUBCHIP_W'(ext_epoch_r * ext_step_new_r);

        // Aligned commit test of each overlay pick
        for (int k = 0; k < OVL_PICKS; k++) begin
          o_align_match[k] <= o_ovl_picks[k] == i_align_res;
        end
      end

      // Epoch terms one epoch either side of the stored epoch
      step_r[4]: begin
        o_sc_ext_old[0] <= ext_old_r - ext_step_old_r;
        o_sc_ext_old[1] <= ext_old_r;
        o_sc_ext_old[2] <= ext_old_r + ext_step_old_r;
        o_sc_ext_new[0] <= ext_new_r - ext_step_new_r;
        o_sc_ext_new[1] <= ext_new_r;
        o_sc_ext_new[2] <= ext_new_r + ext_step_new_r;
      end

      // Commit switch not before the tic's vector
      step_r[DIFF_PARTS+1]: begin
        if (!i_commit_valid || !diff_r[DIFF_PARTS-1][DIFF_W-1] &&
            SMP_IDX_W'(diff_r) >= SMP_IDX_W'(BLOCK_SAMPLES)) begin
          o_commit_vec <= VEC_NONE;
        end else if (diff_r[DIFF_PARTS-1][DIFF_W-1]) begin
          o_commit_vec <= '0;
        end else begin
          o_commit_vec <= {1'b0, vec_of(diff_r[0][OFS_W-1:0])};
        end
      end

      default: ;
    endcase
  end

  // Closing epoch check
  // verilog_format: off
  a_due_epoch: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[4] |-> o_due_epoch == i_dump_epoch + EPOCH_W'(i_int_epochs))
    else $error("%m: closing epoch is not the dumped epoch plus the integration length");
  // verilog_format: on

endmodule
