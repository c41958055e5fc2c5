import "DPI-C" function int jg_lz4_compress(input bit [8191:0] src, output bit [8191:0] dst);
import "DPI-C" function int jg_lz4_decompress(input bit [8191:0] src, input int src_len, output bit [8191:0] dst);
