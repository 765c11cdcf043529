// Checker for lpps_rr_arb

module lpps_rr_arb_chk #(
    parameter int N  = 16,
    parameter int IW = (N > 1) ? $clog2(N) : 1
) (
    input logic          clk,
    input logic          rst_n,
    input logic [ N-1:0] req,
    input logic          advance,
    input logic [ N-1:0] grant,
    input logic [IW-1:0] grant_index,
    input logic          grant_valid
);

  // Shadow pointer and the first requester at or after it
  int unsigned pointer;
  int unsigned expected_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= 0;
    end else if (advance && grant_valid) begin
      pointer <= (32'(grant_index) + 1) % N;
    end
  end

  always_comb begin
    expected_index = 0;
    for (int offset = N - 1; offset >= 0; offset--) begin
      if (req[(pointer+offset)%N]) begin
        expected_index = (pointer + offset) % N;
      end
    end
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance}))
  else $error("lpps_rr_arb: req or advance is X");

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|req))
  else $error("lpps_rr_arb: grant_valid does not match req");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $onehot(grant))
  else $error("lpps_rr_arb: grant %b is not one-hot", $sampled(grant));

  a_no_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid |-> grant == '0)
  else $error("lpps_rr_arb: grant without a request");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("lpps_rr_arb: grant %b outside req %b", $sampled(grant), $sampled(req));

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else
    $error(
        "lpps_rr_arb: grant_index %0d does not match grant %b",
        $sampled(
            grant_index
        ),
        $sampled(
            grant
        )
    );

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> 32'(grant_index) == expected_index)
  else
    $error(
        "lpps_rr_arb: granted %0d, expected %0d", $sampled(grant_index), $sampled(expected_index)
    );

endmodule
