# The row changes one stage module of the parser, so that module alone is compared with its
# registers matched. Equal outputs of the module make the whole parser equal.
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/dcmp/jg_dcmp_pkg.sv gold/rtl/dcmp/jg_dcmp_parse_tab.sv --top jg_dcmp_parse_tab
prep -flatten -top jg_dcmp_parse_tab
memory_map
opt_clean
rename jg_dcmp_parse_tab gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/dcmp/jg_dcmp_pkg.sv gate/rtl/dcmp/jg_dcmp_parse_tab.sv --top jg_dcmp_parse_tab
prep -flatten -top jg_dcmp_parse_tab
memory_map
opt_clean
rename jg_dcmp_parse_tab gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -short
equiv_induct -seq 1
equiv_status -assert
