  // ECC, ERROR LOG, COUNTERS AND PORT CAP

  task run_csr(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
