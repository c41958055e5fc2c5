[gold]
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/dcmp/jg_dcmp_pkg.sv gold/rtl/dcmp/jg_dcmp_parse.sv --top jg_dcmp_parse
prep -top jg_dcmp_parse
memory_map
opt_clean

[gate]
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/dcmp/jg_dcmp_pkg.sv gate/rtl/dcmp/jg_dcmp_parse.sv --top jg_dcmp_parse
prep -top jg_dcmp_parse
memory_map
opt_clean

# the parsed slots carry fields that are never read, so they are not cut points
[match jg_dcmp_parse]
gold-nomatch slot*
gate-nomatch slot*
gold-nomatch check_first*
gate-nomatch check_first*

[strategy sat]
use sat
depth 5
