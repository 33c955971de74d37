# Elaboration checks run by `make elab` inside Yosys after read_slang:
#   - the design elaborates with ori_lint_top on top;
#   - no latch other than one of the integrated clock gate model (ori_tech_clkgate, which under
#     SYNTHESIS is the platform's clock-gate cell, read as a black box);
#   - after flattening, no undriven net, no multiply driven net, no combinational loop
#     (check -assert turns each of these warnings into an error).
# read_slang elaborates and flattens the hierarchy; latches are told apart by source file.
yosys hierarchy -check -top ori_lint_top
yosys proc
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u a:src=*ori_tech_clkgate.sv* %d}
yosys flatten
yosys opt_clean
yosys check -assert
yosys stat -width
