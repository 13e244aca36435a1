[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_array_pair.sv --top grd_array_pair -G NUM_PORTS=2 -G DOWN_DELAY=4 -G ENABLE_GUARD=4 -G DISABLE_GUARD=8
read_slang grd_pkg.sv grd_array_pair_props.sv top.sv --top top
prep -top top

[files]
rtl/grd_pkg.sv
rtl/frontend/grd_array_pair.sv
dv/formal/grd_array_pair_props.sv

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int NUM_PORTS    = 2,
    parameter int ENABLE_GUARD = 4
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_en,
    input logic      [   PORT_W-1:0]                 i_ref_port,
    input logic      [SMP_IDX_W-1:0]                 i_time,
    input logic      [NUM_PORTS-1:0]                 i_fifo_valid,
    input fe_entry_t [NUM_PORTS-1:0]                 i_fifo_data,
    input logic      [NUM_PORTS-1:0]                 i_live,
    input logic      [NUM_PORTS-1:0]                 i_lost,
    input logic      [NUM_PORTS-1:0]                 i_await,
    input logic      [NUM_PORTS-1:0]                 i_in_reset,
    input logic      [NUM_PORTS-1:0][DROP_RUN_W-1:0] i_inserted
);

  logic                                 first_r = 1'b1;
  logic [   PORT_W-1:0]                 slot_r;
  logic [NUM_PORTS-1:0]                 o_pop;
  logic [NUM_PORTS-1:0]                 o_insert;
  logic [NUM_PORTS-1:0]                 o_skip;
  logic [NUM_PORTS-1:0]                 o_go_live;
  logic [NUM_PORTS-1:0]                 o_clear_await;
  logic [NUM_PORTS-1:0][DROP_RUN_W-1:0] o_drops;
  logic                                 o_active;
  logic                                 o_leave;
  logic                                 o_emit_valid;
  logic                                 o_emit_erased;
  logic [    RAW_W-1:0]                 o_emit_i;
  logic [    RAW_W-1:0]                 o_emit_q;
  logic                                 o_emit_mark;
  logic                                 o_emit_first;
  logic [    TAG_W-1:0]                 o_emit_tag;
  logic [SMP_IDX_W-1:0]                 o_emit_index;
  logic                                 o_up;
  logic                                 o_unpaired;
  logic                                 o_port_down;
  logic                                 o_time_valid;
  logic [SMP_IDX_W-1:0]                 o_time;
  logic [   PORT_W-1:0]                 o_count_element;
  logic                                 o_count_live;
  logic                                 o_evt_down;
  logic                                 o_evt_pair_error;
  logic                                 time_seen_r;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // The round-robin slot of the front end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + PORT_W'(1);
    end
  end

  grd_array_pair u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (slot_r),
      .i_en            (i_en),
      .i_ref_port      (i_ref_port),
      .i_time          (i_time),
      .i_fifo_valid    (i_fifo_valid),
      .i_fifo_data     (i_fifo_data),
      .i_live          (i_live),
      .i_lost          (i_lost),
      .i_await         (i_await),
      .i_in_reset      (i_in_reset),
      .i_inserted      (i_inserted),
      .o_pop           (o_pop),
      .o_insert        (o_insert),
      .o_skip          (o_skip),
      .o_go_live       (o_go_live),
      .o_clear_await   (o_clear_await),
      .o_drops         (o_drops),
      .o_active        (o_active),
      .o_leave         (o_leave),
      .o_emit_valid    (o_emit_valid),
      .o_emit_erased   (o_emit_erased),
      .o_emit_i        (o_emit_i),
      .o_emit_q        (o_emit_q),
      .o_emit_mark     (o_emit_mark),
      .o_emit_first    (o_emit_first),
      .o_emit_tag      (o_emit_tag),
      .o_emit_index    (o_emit_index),
      .o_up            (o_up),
      .o_unpaired      (o_unpaired),
      .o_port_down     (o_port_down),
      .o_time_valid    (o_time_valid),
      .o_time          (o_time),
      .o_count_element (o_count_element),
      .o_count_live    (o_count_live),
      .o_evt_down      (o_evt_down),
      .o_evt_pair_error(o_evt_pair_error)
  );

  grd_array_pair_props #(
      .NUM_PORTS   (NUM_PORTS),
      .ENABLE_GUARD(ENABLE_GUARD)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (slot_r),
      .i_time      (i_time),
      .o_emit_valid(o_emit_valid),
      .o_emit_first(o_emit_first),
      .o_emit_tag  (o_emit_tag),
      .o_emit_index(o_emit_index),
      .o_active    (o_active),
      .o_time_valid(o_time_valid),
      .o_time      (o_time)
  );

  // First count of an array period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_active) begin
      time_seen_r <= 1'b0;
    end else if (o_time_valid) begin
      time_seen_r <= 1'b1;
    end
  end

  // A round of every element, and then one with a tag of its own
  c_round: cover property (@(posedge i_clk) i_rst_n && o_emit_valid && slot_r == 2'd1);
  c_second_round: cover property (@(posedge i_clk)
      i_rst_n && o_emit_valid && slot_r == 2'd1 && !o_emit_first);

  // Enabling left for down, and for disabling with EN cleared during it
  c_enable_down: cover property (@(posedge i_clk)
      i_rst_n && o_time_valid && !time_seen_r && $past(i_en, 2));
  c_enable_abort: cover property (@(posedge i_clk)
      i_rst_n && o_time_valid && !time_seen_r && !$past(i_en, 2) && $past(i_en, 6));

endmodule
