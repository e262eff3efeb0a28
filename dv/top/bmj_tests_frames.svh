// Lookup capacity, pacing beside unpaced bulk data and the ACK frames' fields

function automatic bmj_test frames_test(bmj_env env, string name);
  case (name)
    default: return null;
  endcase
endfunction
