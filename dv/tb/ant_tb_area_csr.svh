// TEST FACTORY
function automatic ant_test make_test_csr(string name, ant_env env);
  case (name)
    default: return null;
  endcase
endfunction
