// TEST FACTORY
function automatic ant_test make_test_abort(string name, ant_env env);
  case (name)
    default: return null;
  endcase
endfunction
