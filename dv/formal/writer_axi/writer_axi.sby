# =============================================================================
# writer_axi.sby
# Result writer burst, response and completion proof
# =============================================================================

[tasks]
shape
completion
buffer
last

[options]
shape: mode prove
shape: depth 1
buffer: mode prove
buffer: depth 1
completion: mode prove
completion: depth 1
last: mode bmc
last: depth 18
timeout 480

[engines]
smtbmc bitwuzla

[script]
shape: read_slang -D FORMAL -D WRITER_SHAPE -D LEMMA_FIFO -D LEMMA_SHAPE ryg_pkg.sv ryg_fifo.sv ryg_writer_cursor.sv ryg_writer_job.sv ryg_writer_arbiter.sv ryg_writer_axi.sv ryg_writer_axi_formal.sv --top ryg_writer_axi_formal
completion: read_slang -D FORMAL -D WRITER_CMPL -D LEMMA_FIFO -D LEMMA_SHAPE -D LEMMA_MODEL -D LEMMA_JOB ryg_pkg.sv ryg_fifo.sv ryg_writer_cursor.sv ryg_writer_job.sv ryg_writer_arbiter.sv ryg_writer_axi.sv ryg_writer_axi_formal.sv --top ryg_writer_axi_formal
buffer: read_slang -D FORMAL -D WRITER_BUFFER -D WRITER_OWED -D LEMMA_FIFO -D LEMMA_SHAPE -D LEMMA_MODEL -D LEMMA_BUFFER ryg_pkg.sv ryg_fifo.sv ryg_writer_cursor.sv ryg_writer_job.sv ryg_writer_arbiter.sv ryg_writer_axi.sv ryg_writer_axi_formal.sv --top ryg_writer_axi_formal
last: read_slang -D FORMAL -D WRITER_LAST ryg_pkg.sv ryg_fifo.sv ryg_writer_cursor.sv ryg_writer_job.sv ryg_writer_arbiter.sv ryg_writer_axi.sv ryg_writer_axi_formal.sv --top ryg_writer_axi_formal
prep -top ryg_writer_axi_formal
# Memories become flip-flops, so their unused data bits drop out of the proof
memory_map
opt_clean

[files]
../../../rtl/ryg_pkg.sv
../../../rtl/common/ryg_fifo.sv
../../../rtl/writer/ryg_writer_cursor.sv
../../../rtl/writer/ryg_writer_job.sv
../../../rtl/writer/ryg_writer_arbiter.sv
../../../rtl/writer/ryg_writer_axi.sv
ryg_writer_axi_formal.sv
