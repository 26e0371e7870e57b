// Arbitration and scrub rules inside one operand-store bank.
module ozp_opstore_bank_chk #(
    parameter NUM_REQ = 6
) (
    input wire               clk,
    input wire               rst_n,
    input wire [NUM_REQ-1:0] arb_req,
    input wire [NUM_REQ-1:0] arb_grant,
    input wire               ram_en,
    input wire               scrub_active_reg
);

  a_one_grant :
  assert property (@(posedge clk) $onehot0(arb_grant))
  else $error("bank granted %b", arb_grant);

  a_grant_requested :
  assert property (@(posedge clk) (arb_grant & ~arb_req) == 0)
  else $error("bank granted %b for requests %b", arb_grant, arb_req);

  a_work_conserving :
  assert property (@(posedge clk) (arb_req != 0) == (arb_grant != 0))
  else $error("bank idle with requests %b", arb_req);

  a_ram_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ram_en)
  else $error("bank RAM enabled during reset");

  a_scrub_requests :
  assert property (@(posedge clk) disable iff (!rst_n) arb_req[NUM_REQ-1] == scrub_active_reg)
  else $error("scrubber request does not follow its state");

  c_scrub_contended :
  cover property (@(posedge clk) disable iff (!rst_n)
      arb_req[NUM_REQ-1] && arb_req[NUM_REQ-2:0] != 0);

endmodule
