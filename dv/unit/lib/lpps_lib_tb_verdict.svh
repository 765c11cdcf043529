// Verdict and cycle watchdog of a library testbench, with done, errors,
// MAX_CYCLES and clk in scope
initial begin
  wait (&done);
  if (errors.sum() == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors.sum());
  end
  $finish;
end

initial begin
  repeat (MAX_CYCLES) @(posedge clk);
  $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  $fatal(1, "watchdog");
end

