// Reset handshake of one side of grd_async_fifo
//
// A reset raises our request, which stays up until the peer's acknowledge is
// seen, so the peer notices even a one-cycle reset. Our acknowledge follows the
// peer's request, and we are down while either request is up. After that we
// wait SETTLE more cycles, so that a pointer jump caused by either reset has
// left the pointer synchronizers before we take a transfer.
module grd_async_fifo_link #(
    parameter int STAGES = 2,
    parameter int SETTLE = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_peer_request,
    input  logic i_peer_ack,
    output logic o_request,
    output logic o_ack,
    output logic o_up
);

  localparam int SETTLE_WIDTH = $clog2(SETTLE + 1);

  logic                    request_r;
  logic                    ack_r;
  logic [SETTLE_WIDTH-1:0] settle_r;
  logic                    peer_request;
  logic                    peer_ack;
  logic                    quiet;

  grd_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_peer_request, i_peer_ack}),
      .o_q    ({peer_request, peer_ack})
  );

  // An acknowledge still up from an earlier exchange can end our request early.
  // That is safe because the peer was then down, with its pointer at zero,
  // after our reset.
  assign quiet = !request_r && !ack_r && !peer_request;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b1;
      ack_r     <= 1'b0;
      settle_r  <= '0;
    end else begin
      request_r <= request_r && !peer_ack;
      ack_r     <= peer_request;
      if (!quiet) begin
        settle_r <= '0;
      end else if (settle_r != SETTLE_WIDTH'(SETTLE)) begin
        settle_r <= settle_r + 1'b1;
      end
    end
  end

  assign o_request = request_r;
  assign o_ack     = ack_r;
  assign o_up      = quiet && settle_r == SETTLE_WIDTH'(SETTLE);

  // Handshake checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r && !peer_ack |=> request_r)
  else $error("%m: request dropped before the peer acknowledged");
  a_request_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(request_r) |-> !$past(i_rst_n))
  else $error("%m: request raised outside reset");

endmodule
