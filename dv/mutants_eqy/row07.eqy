# ============================================================================
# row07.eqy : cmx_csr counter loop bound, out-of-range write
# ============================================================================
[options]
splitnets off

[gold]
read_slang -D SYNTHESIS gold/rtl/cmx_pkg.sv gold/rtl/cmx_regfile_model.sv gold/rtl/fakeregfile_32x46.sv gold/rtl/fakeregfile_64x64.sv gold/rtl/fakeregfile_128x64.sv gold/rtl/cmx_ram_1r1w.sv gold/rtl/cmx_csr.sv --top cmx_csr --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64
hierarchy -top cmx_csr
prep -top cmx_csr
blackbox cmx_ram_1r1w*
opt -fast

[gate]
read_slang -D SYNTHESIS gate/rtl/cmx_pkg.sv gate/rtl/cmx_regfile_model.sv gate/rtl/fakeregfile_32x46.sv gate/rtl/fakeregfile_64x64.sv gate/rtl/fakeregfile_128x64.sv gate/rtl/cmx_ram_1r1w.sv gate/rtl/cmx_csr.sv --top cmx_csr --blackboxed-module fakeregfile_32x46 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64
hierarchy -top cmx_csr
prep -top cmx_csr
blackbox cmx_ram_1r1w*
opt -fast

[strategy sat]
use sat
depth 5
