// Self-test of the estimator's reference model, and its DPI packing on cases worked by hand
module tb_est_cmodel;

  import dh_est_pkg::*;
  import dh_est_dpi_pkg::*;

  int checks;
  int failures;

  function automatic void check(input string name, input longint got, input longint expected);
    checks++;
    if (got != expected) begin
      failures++;
      $display("ERROR: %s: got %0d, expected %0d", name, got, expected);
    end
  endfunction

  // C side: CORDIC against atan2, polarity sequence, P matrix, reciprocal, constant channel smoothing
  task automatic test_self();
    check("model self-test failures", dh_est_dpi_self_test(0), 0);
  endtask

  // CORDIC through DPI: a quarter turn of (x0, 0) lands on the y axis
  task automatic test_cordic();
    longint x;
    longint y;
    int angle;
    dh_est_dpi_cordic_rot(longint'(CORDIC_X0), 0, 1 << 22, x, y);
    check("quarter turn x near 0", (x > -8 && x < 8), 1);
    check("quarter turn y near 2^15", (y > 32760 && y < 32776), 1);
    angle = dh_est_dpi_cordic_vec(0, -100000);
    check("vector on -y near 3/4 turn", (angle > (3 << 22) - 40 && angle < (3 << 22) + 40), 1);
    check("polarity 4", dh_est_dpi_polarity(4), -1);
    check("polarity 7", dh_est_dpi_polarity(7), 1);
  endtask

  // Zero phase and slope leave a sample as rnd(y 32772 / 2^15)
  task automatic test_rotate();
    bit [SAMPLES_W-1:0] y;
    bit [SAMPLES_W-1:0] y_out;
    int saturated;
    y = '0;
    y[15:0] = 16'd10000;
    y[31:16] = -16'sd20000;
    saturated = dh_est_dpi_rotate(y, 5, 0, 0, 5, y_out);
    check("rotate no saturation", saturated, 0);
    check("rotate re", $signed(y_out[15:0]), 10001);
    check("rotate im", $signed(y_out[31:16]), -20003);
    y[15:0]   = 16'sh7fff;
    saturated = dh_est_dpi_rotate(y, 5, 0, 0, 5, y_out);
    check("rotate saturation", saturated, 1);
    check("rotate saturated re", $signed(y_out[15:0]), 32767);
  endtask

  // Register reset values and legality through DPI
  task automatic test_registers();
    int rdata;
    dh_est_dpi_reset();
    check("ID", dh_est_dpi_apb(0, 'h000, 0, rdata), 0);
    check("ID value", rdata, 'h44484531);
    check("CTRL reset error", dh_est_dpi_apb(0, 'h00C, 0, rdata), 0);
    check("CTRL reset", rdata, 'h1D);
    check("TAPS zero refused", dh_est_dpi_apb(1, 'h014, 0, rdata), 1);
    check("unmapped read", dh_est_dpi_apb(0, 'h100, 0, rdata), 1);
    check("unmapped read zero", rdata, 0);
    check("BUILD write refused", dh_est_dpi_apb(1, 'h008, 0, rdata), 1);
    check("BUILD", dh_est_dpi_apb(0, 'h008, 0, rdata), 0);
    check("BUILD value", rdata, N_ANT | (N_SLOTS << 8) | (N_TONES << 16));
  endtask

  initial begin
    test_self();
    test_cordic();
    test_rotate();
    test_registers();
    if (failures == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("ERROR: %0d of %0d checks failed", failures, checks);
    $finish;
  end

endmodule
