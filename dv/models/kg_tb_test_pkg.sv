// Test selection

package kg_tb_test_pkg;
  // Name given by +test, empty when none is
  function automatic string test_name();
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    return name;
  endfunction

  function automatic bit picked(string name);
    return test_name() == name;
  endfunction
endpackage
