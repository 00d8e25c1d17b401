module tb_rhn_sf;

  import rhn_pkg::*;
  import rhn_sf_tb_pkg::*;

  parameter int unsigned NumSets = 64;

  logic clk;

  rhn_sf_tb_if bus (.clk(clk));

  // victim-reserve output of the tracker, which discounts the claim of its own cycle
  assign bus.victim_avail = !bus.reserve_block && (bus.reserve > int'(bus.victim_valid));

  rhn_sf #(
      .NumEntries(NumEntries),
      .NumSets   (NumSets)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .ready_o        (bus.ready),
      .lookup_valid_i (bus.lookup_valid),
      .lookup_i       (bus.lookup),
      .lookup_ready_o (bus.lookup_ready),
      .update_valid_i (bus.update_valid),
      .update_i       (bus.update),
      .update_ready_o (bus.update_ready),
      .res_valid_o    (bus.res_valid),
      .res_o          (bus.res),
      .done_valid_o   (bus.done_valid),
      .done_o         (bus.done),
      .victim_valid_o (bus.victim_valid),
      .victim_o       (bus.victim),
      .victim_avail_i (bus.victim_avail),
      .probe_valid_o  (bus.probe_valid),
      .probe_line_o   (bus.probe_line),
      .probe_hit_i    (bus.probe_hit),
      .walk_valid_i   (bus.walk_valid),
      .walk_set_i     (bus.walk_set),
      .walk_exit_i    (bus.walk_exit),
      .walk_disabled_i(bus.walk_disabled),
      .walk_ready_o   (bus.walk_ready),
      .walk_valid_o   (bus.walk_result_valid),
      .walk_match_o   (bus.walk_match),
      .walk_line_o    (bus.walk_line),
      .idle_o         (bus.idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    sf_bench bench;
    longint unsigned seed;
    string only;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", only)) only = "all";
    if (NumSets < 64) $fatal(1, "FAIL: the rhn_sf scenarios need NumSets of 64 or more");
    bus.rst_n = 1'b0;
    bus.reserve = ReserveSize;
    bus.reserve_block = 1'b0;
    $display("rhn_sf unit test: NumSets %0d, seed %0d, test %s", NumSets, seed, only);
    bench = new(bus, NumSets, seed);
    fork
      bench.drive_loop();
      bench.check_loop();
    join_none
    bench.run_tests(only);
    bench.report();
    if (bench.errors != 0) $fatal(1, "FAIL: rhn_sf unit test, %0d errors", bench.errors);
    $display("PASS: rhn_sf unit test");
    $finish;
  end

endmodule
