function automatic rn_test create_flush_test(string name, rn_env env);
  case (name)
    default: return create_corr_test(name, env);
  endcase
endfunction
