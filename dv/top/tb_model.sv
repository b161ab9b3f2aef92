// Python model tests, run from the simulator

module tb_model;
  initial begin
    string script = "dv/model/test_gcn_float.py";
    int status;
    void'($value$plusargs("script=%s", script));
    $display("tb_model: python3 -B %s", script);
    status = $system($sformatf("python3 -B %s", script));
    if (status == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (1 errors)");
      $fatal(1, "tb_model: %s exited with %0d", script, status);
    end
  end
endmodule
