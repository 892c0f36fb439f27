[options]
mode bmc
depth 28

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_cells_formal ytd_pkg.sv ytd_cell_wr_if.sv ytd_cell_rd_if.sv ytd_buffer_queue_if.sv ytd_ram_1r1w.sv ytd_ram_1rw.sv ytd_cell_buffer_free_list.sv ytd_cell_buffer_reader.sv ytd_cell_buffer.sv ytd_cell_buffer_cells_proof_checker.sv ytd_cell_buffer_cells_proof_bind.sv ytd_cells_formal.sv
prep -top ytd_cells_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/if/ytd_cell_wr_if.sv
../../rtl/if/ytd_cell_rd_if.sv
../../rtl/if/ytd_buffer_queue_if.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/ram/ytd_ram_1rw.sv
../../rtl/unit/ytd_cell_buffer_free_list.sv
../../rtl/unit/ytd_cell_buffer_reader.sv
../../rtl/unit/ytd_cell_buffer.sv
../../rtl/assert/ytd_cell_buffer_cells_proof_checker.sv
../../rtl/assert/ytd_cell_buffer_cells_proof_bind.sv
ytd_cells_formal.sv
