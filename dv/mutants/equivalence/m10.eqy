[gold]
read_slang --no-implicit-memories --top czf_validator @GOLD@/rtl/czf_pkg.sv @GOLD@/rtl/regs/czf_regs_pkg.sv @GOLD@/rtl/regs/czf_validator.sv
prep -top czf_validator

[gate]
read_slang --no-implicit-memories --top czf_validator @GATE@/rtl/czf_pkg.sv @GATE@/rtl/regs/czf_regs_pkg.sv @GATE@/rtl/regs/czf_validator.sv
prep -top czf_validator

# Leave the check stage flags unmatched so that their reset values are compared through the entry checks that read them
[match czf_validator]
gold-nomatch check_first
gate-nomatch check_first
gold-nomatch check_valid
gate-nomatch check_valid

[strategy sby]
use sby
depth 4
engine smtbmc yices
