function automatic rn_test create_corr_test(string name, rn_env env);
  case (name)
    default: return create_stress_test(name, env);
  endcase
endfunction
