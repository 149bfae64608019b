function automatic rn_test create_stress_test(string name, rn_env env);
  case (name)
    default: return null;
  endcase
endfunction
