// Job order, producer chains and groups

task run_order(string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
