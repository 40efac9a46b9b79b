# AXI4 manager protocol on the ports of sbr_axi at the SBR_SMALL sizes,
# k-induction. The runs of the write channels, the AR rate, the 4 KB rule and
# the read limit need the harness's helper invariants.
[tasks]
reset
hold
attributes
valid_hold
write_cache
boundary
read_rate
write_data
read_limit
write_limit

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
reset: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_RESET sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
hold: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_HOLD sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
attributes: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_READ_HELPERS -DSBR_AXI_ATTRIBUTES sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
valid_hold: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_WRITE_HELPERS -DSBR_AXI_VALID_HOLD sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
write_cache: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_WRITE_HELPERS -DSBR_AXI_WRITE_CACHE sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
boundary: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_READ_HELPERS -DSBR_AXI_WRITE_HELPERS -DSBR_AXI_BOUNDARY sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
read_rate: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_READ_HELPERS -DSBR_AXI_READ_RATE sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
write_data: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_WRITE_HELPERS -DSBR_AXI_WRITE_DATA sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
read_limit: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_READ_HELPERS -DSBR_AXI_READ_LIMIT sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
write_limit: read_slang -DSBR_SMALL -DFORMAL -DSBR_AXI_WRITE_HELPERS -DSBR_AXI_WRITE_LIMIT sbr_pkg.sv sbr_capture_pkg.sv sbr_fifo.sv sbr_formal_ram_1r1w.sv sbr_capture_fifo.sv sbr_capture_write.sv sbr_capture.sv sbr_axi_stream.sv sbr_axi_nbr_buffer.sv sbr_axi.sv sbr_axi_bus_check.sv sbr_axi_bus_formal.sv --top sbr_axi_bus_formal
prep -top sbr_axi_bus_formal
memory_map
opt -fast

[files]
../../rtl/sbr_pkg.sv
../../rtl/sbr_capture_pkg.sv
../../rtl/sbr_fifo.sv
sbr_formal_ram_1r1w.sv
../../rtl/sbr_capture_fifo.sv
../../rtl/sbr_capture_write.sv
../../rtl/sbr_capture.sv
../../rtl/sbr_axi_stream.sv
../../rtl/sbr_axi_nbr_buffer.sv
../../rtl/sbr_axi.sv
sbr_axi_bus_check.sv
sbr_axi_bus_formal.sv
