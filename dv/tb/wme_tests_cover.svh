// Directed jobs for cover points no other test reaches

task run_cover(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
