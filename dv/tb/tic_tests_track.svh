// FACTORY
function automatic tic_test track_test_for(string name, virtual tic_tb_if vif, longint unsigned seed);
  return null;
endfunction
