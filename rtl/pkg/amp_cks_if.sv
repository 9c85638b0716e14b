// amp_cks_if: checksums of a segment's uncompressed bytes (valid/ready), checksum engine to
// encoder, for the zlib or gzip trailer. isize is the byte count modulo 2^32.
interface amp_cks_if
  import amp_pkg::*;
(
  input logic clk_i
);
  logic             valid;
  logic             ready;
  logic [TAG_W-1:0] tag;
  logic [     31:0] crc32;
  logic [     31:0] adler32;
  logic [     31:0] isize;

  modport src(output valid, input ready, output tag, output crc32, output adler32, output isize);
  modport dst(input valid, output ready, input tag, input crc32, input adler32, input isize);
  modport mon(input valid, input ready, input tag, input crc32, input adler32, input isize);
endinterface : amp_cks_if
