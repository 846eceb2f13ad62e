  // TABLE WRITES TAKEN BY THE UNITS

  // A take counted at the edge that ends cycle t reaches the model at the
  // falling edge in cycle t + 1, before the host writes of that cycle.
  int unsigned table_takes_applied = 0;

  // the monitor marks itself bound at time 0
  initial begin
    #1;
    model.table_writes_tracked = table_mon_bound;
  end

  always @(negedge clk) begin
    if (!rst_n) table_takes_applied = table_writes_taken;
    while (table_takes_applied != table_writes_taken) begin
      model.table_write_taken();
      table_takes_applied++;
    end
  end

  function automatic bit hole_test(string name);
    return 0;
  endfunction

  task automatic run_hole_test(string name);
  endtask
