# Both rows change only the combinational decode, so both sides keep the same registers
# and a register-matched induction proves them equal. A partitioned proof of the grown
# module does not finish.
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/dcmp/jg_dcmp_pkg.sv gold/rtl/dcmp/jg_dcmp_parse.sv --top jg_dcmp_parse
prep -top jg_dcmp_parse
memory_map
opt_clean
rename jg_dcmp_parse gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/dcmp/jg_dcmp_pkg.sv gate/rtl/dcmp/jg_dcmp_parse.sv --top jg_dcmp_parse
prep -top jg_dcmp_parse
memory_map
opt_clean
rename jg_dcmp_parse gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# the parsed slots carry fields that are never read, so they are not matched
rename -hide gold/w:slot gold/w:check_first gate/w:slot gate/w:check_first

# short cones stop at the matched signals, which keeps each step small
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -seq 1
equiv_status -assert
