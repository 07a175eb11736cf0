class hbd_tests_rules;
  function longint unsigned budget(string name);
    return 0;
  endfunction

  task run(string name);
  endtask
endclass
