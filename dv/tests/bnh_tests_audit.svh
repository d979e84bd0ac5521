  // Tests of this group, dispatched by name
  task run_audit(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
