task automatic run_stress(input string name, output bit found);
  found = 1;
  case (name)
    default: found = 0;
  endcase
endtask
