// every counter after reset, with no access or command since
task automatic test_counters_after_reset();
  string names[] = '{
      "BUSY_CYCLES",
      "LANES_ACTIVE",
      "FETCH_TAG_STALL",
      "FETCH_SLOT_STALL",
      "LANES_OPERAND_WAIT",
      "WB_STALL",
      "RING_WAIT",
      "HOST_HELD_CYCLES",
      "COMMANDS_COMPLETED",
      "FAULTS",
      "CANCELLED",
      "REFUSED",
      "WRITE_ERRORS",
      "HOST_HELD"
  };
  repeat (20) @(posedge clk_i);

  foreach (names[index]) begin
    longint unsigned value;
    read_counter(RegCounters + 8 * index, value);
    if (value != 0) tb_error($sformatf("%s reads %0d after reset, expected 0", names[index], value));
  end
endtask
