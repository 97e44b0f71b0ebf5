// Variable-node bank: posteriors of the columns p + k M_MAX.
module lbo_vnp
  import lbo_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_load,
    input  logic [ BANK_COLS-1:0][PRIOR_W-1:0] i_prior,
    input  logic                               i_send,
    input  logic                               i_send_valid,
    input  logic [BANK_IDX_W-1:0]              i_send_index,
    output logic [      POST_W:0]              o_send,        // {valid, posterior}
    input  logic                               i_add,
    input  logic                               i_add_valid,
    input  logic [BANK_IDX_W-1:0]              i_add_index,
    input  logic [     MSG_W-1:0]              i_msg,
    output logic [ BANK_COLS-1:0][ POST_W-1:0] o_post
);

  logic [BANK_COLS-1:0][POST_W-1:0] post_r;
  logic [POST_W:0] send_r;
  logic [POST_W-1:0] sum;

  // POSTERIORS
  // The accumulation starts from the prior, so the posterior of a variable pass
  // is complete with its last message and needs no final add. The add reads
  // and writes its entry in one cycle, because a column can take messages in
  // consecutive slots.
  assign sum = post_r[i_add_index] + {{(POST_W - MSG_W) {i_msg[MSG_W-1]}}, i_msg};

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < BANK_COLS; c++) begin
      if (i_load) begin
        post_r[c] <= {{(POST_W - PRIOR_W) {i_prior[c][PRIOR_W-1]}}, i_prior[c]};
      end else if (i_add && i_add_valid && (i_add_index == BANK_IDX_W'(c))) begin
        post_r[c] <= sum;
      end
    end
  end

  // CHECK PASS SEND
  always_ff @(posedge i_clk) begin
    send_r <= {i_send && i_send_valid, post_r[i_send_index]};
  end

  assign o_send = send_r;
  assign o_post = post_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (BANK_COLS * VN_BANKS != N_MAX || BANK_COLS > (1 << BANK_IDX_W)) begin : g_bad_bank
    $error("lbo_vnp: the banks do not hold N_MAX columns");
  end
  a_add_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_add |-> !$isunknown(
      {i_add_valid, i_add_index}
  ))
  else $error("bank add with unknown schedule bits");
  a_add_msg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_add && i_add_valid) |-> !$isunknown(
      i_msg
  ))
  else $error("bank add with unknown message");
  a_add_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_add && i_add_valid) |-> int'(i_add_index) < BANK_COLS)
  else $error("bank add index past the bank");
  a_send_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_send && i_send_valid) |-> !$isunknown(
      i_send_index
  ) && (int'(i_send_index) < BANK_COLS))
  else $error("bank send index unknown or past the bank");
  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_add))
  else $error("bank load and add overlap");
`endif

endmodule
