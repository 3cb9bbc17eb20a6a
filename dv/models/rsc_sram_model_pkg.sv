// SRAM model registry

package rsc_sram_model_pkg;

  // Hierarchical names of every SRAM model instance, filled at time zero
  string instances[$];

  function automatic int unsigned count_under(string scope);
    int unsigned count = 0;
    foreach (instances[i]) begin
      if (instances[i].len() > scope.len() && instances[i].substr(
              0, scope.len()
          ) == {scope, "."}) begin
        count++;
      end
    end
    return count;
  endfunction

  // Scope above the innermost block of a hierarchical name
  function automatic string parent_scope(string path);
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == ".") begin
        return path.substr(0, i - 1);
      end
    end
    return path;
  endfunction

endpackage
