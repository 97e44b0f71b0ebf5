// Variable-node bank: posteriors of columns 2p and 2p + 1.
module lbo_vnp
  import lbo_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_load,
    input  logic [      1:0][PRIOR_W-1:0] i_prior,
    input  logic                          i_send,
    input  logic                          i_send_valid,
    input  logic                          i_send_select,
    output logic [ POST_W:0]              o_send,         // {valid, posterior}
    input  logic                          i_add,
    input  logic                          i_add_valid,
    input  logic                          i_add_select,
    input  logic [MSG_W-1:0]              i_msg,
    output logic [      1:0][ POST_W-1:0] o_post
);

  logic [1:0][POST_W-1:0] post_r;
  logic [POST_W:0] send_r;

  // POSTERIORS
  // The accumulation starts from the prior, so the posterior of a variable pass
  // is complete with its last message and needs no final add.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      if (i_load) begin
        post_r[c] <= {{(POST_W - PRIOR_W) {i_prior[c][PRIOR_W-1]}}, i_prior[c]};
      end else if (i_add && i_add_valid && (i_add_select == c[0])) begin
        post_r[c] <= post_r[c] + {{(POST_W - MSG_W) {i_msg[MSG_W-1]}}, i_msg};
      end
    end
  end

  // CHECK PASS SEND
  always_ff @(posedge i_clk) begin
    send_r <= {i_send && i_send_valid, i_send_select ? post_r[1] : post_r[0]};
  end

  assign o_send = send_r;
  assign o_post = post_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_add_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add |-> !$isunknown(
      {i_add_valid, i_add_select}
  ))
  else $error("bank add with unknown schedule bits");
  a_add_msg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_add && i_add_valid) |-> !$isunknown(
      i_msg
  ))
  else $error("bank add with unknown message");
  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_add))
  else $error("bank load and add overlap");
`endif

endmodule
