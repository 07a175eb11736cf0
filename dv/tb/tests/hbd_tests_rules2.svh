class hbd_tests_rules2;
  function longint unsigned budget(string name);
    return 0;
  endfunction

  task run(string name);
  endtask
endclass
