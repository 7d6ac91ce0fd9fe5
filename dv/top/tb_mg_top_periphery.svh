// Host periphery and error containment tests

task automatic periphery_group(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
