# The row changes one stage module of the parser, so that module alone is compared with its
# registers matched. Equal outputs of the module make the whole parser equal.
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/dcmp/jg_dcmp_pkg.sv gold/rtl/dcmp/jg_dcmp_parse_check.sv --top jg_dcmp_parse_check
prep -flatten -top jg_dcmp_parse_check
memory_map
opt_clean
rename jg_dcmp_parse_check gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/dcmp/jg_dcmp_pkg.sv gate/rtl/dcmp/jg_dcmp_parse_check.sv --top jg_dcmp_parse_check
prep -flatten -top jg_dcmp_parse_check
memory_map
opt_clean
rename jg_dcmp_parse_check gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# the parsed slots carry fields that are never read, so they are not matched
rename -hide gold/w:slot gold/w:check_first gate/w:slot gate/w:check_first

equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -seq 1
equiv_status -assert
