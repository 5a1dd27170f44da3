  // READ-MODIFY-WRITE AND NARROW TRANSFERS

  task run_rmw(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
