// every register that holds no live state reads its reset value, after power-up and after a slice reset
task automatic check_reset_values(string when);
  logic [11:0] addresses[13] = '{RegQuiesce, RegDctEn, RegDmtEn, RegDomainMember, RegDomainExit, RegDomainStatus,
                                 RegWayDisable, RegWayStatus, RegWalkStatus, RegIrqEn, RegIrqStatus, RegErrStatus,
                                 RegErrInfo};
  logic [31:0] expected[13] = '{32'h0000_0000, 32'h000F_FFFF, 32'h000F_FFFF, 32'h0000_FFFF, 32'h0000_0000,
                                32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000,
                                32'h0000_0000, 32'h0000_0000, 32'h0000_0000};
  logic [31:0] value;
  if (AxiVariant) expected[2] = 32'h0000_0000;
  foreach (addresses[i]) begin
    apb_read(addresses[i], value);
    if (value != expected[i])
      fail($sformatf("%s: register 0x%03h reads 0x%08h, its reset value is 0x%08h", when, addresses[i], value,
                     expected[i]));
  end
endtask

task automatic test_register_reset_values();
  longint taken;
  check_reset_values("after power-up");

  // leave every register away from its reset value, with a walk that created BIs
  set_config(AllRequesters, AllRequesters);
  for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, set0_line(way));
  apb_write(RegIrqEn, 32'h1);
  irq_enabled = 1;
  set_way_disable(32'h0000_0030);
  wait_status_clear(RegWayStatus, 32'h0000_0030, 20000, taken);
  rhn_dpi_way_disable_done(32'h0000_0030);
  wait_quiet();
  set_config(AllRequesters & ~32'h3, AllRequesters & ~32'h5);
  begin
    logic [31:0] walk;
    apb_read(RegWalkStatus, walk);
    if (walk[31:16] == 0) fail("the way-disable walk created no BI, so the reset of BI_COUNT is not shown");
  end

  // slice reset while idle, then the same reads
  running = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  restart_env();
  irq_enabled = 0;
  rst_n <= 1'b1;
  running = 1;
  last_activity = cycle;
  while (rx_credits[ChReq] == 0) @(posedge clk);
  check_reset_values("after a slice reset");
endtask
