// Error and abort at every pipeline stage

task run_stages(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
