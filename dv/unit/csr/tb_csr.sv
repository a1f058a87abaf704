// Unit testbench of the register block, run on a full-size and a small build at once.
module tb_csr;

  logic clk = 1'b0;
  logic full_finished;
  logic small_finished;
  int full_errors;
  int small_errors;
  int unsigned cyc = 0;
  int unsigned watchdog = 400000;
  string mode;

  always #5 clk = ~clk;

  tb_csr_env #(
      .NumQueues(256),
      .PoolLines(4096),
      .MaxFanin (64),
      .Name     ("full")
  ) u_full (
      .clk     (clk),
      .finished(full_finished),
      .errors  (full_errors)
  );

  tb_csr_env #(
      .NumQueues(16),
      .PoolLines(256),
      .MaxFanin (2),
      .Name     ("small")
  ) u_small (
      .clk     (clk),
      .finished(small_finished),
      .errors  (small_errors)
  );

  initial begin
    if (!$value$plusargs("test=%s", mode)) mode = "regs";
    // The environments clear their flags at time 0
    @(posedge clk);
    wait (full_finished === 1'b1 && small_finished === 1'b1);
    if (full_errors + small_errors == 0) begin
      $display("PASS %s cycles=%0d", mode, cyc);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors in the full build, %0d in the small build", mode, full_errors,
               small_errors);
      $fatal(1, "FAIL %s", mode);
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog) begin
      $display("FAIL %s: watchdog at cycle %0d", mode, cyc);
      $fatal(1, "FAIL %s: watchdog", mode);
    end
  end

endmodule
