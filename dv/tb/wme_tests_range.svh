// Wide-range and occupancy measurements

task run_range(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
