import "DPI-C" function int unsigned acg_zlib_crc32(input bit [2015:0] data);
