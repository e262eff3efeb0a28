// Closing frames, FIN completions and raw receive posts

function automatic bmj_test close_test(bmj_env env, string name);
  case (name)
    default: return null;
  endcase
endfunction
