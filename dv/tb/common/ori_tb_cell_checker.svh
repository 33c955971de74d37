// ori_tb_cell_checker: what every checker of a common-cell bench offers: run() drives its cell
// instance and checks it to the end, report() prints its counts, errors counts mismatches.
virtual class ori_tb_cell_checker;
  int unsigned errors;

  pure virtual task run();

  virtual function void report();
  endfunction
endclass
