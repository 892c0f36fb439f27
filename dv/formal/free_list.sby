[options]
mode prove

[engines]
abc pdr

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_free_list_formal ytd_pkg.sv ytd_ram_1r1w.sv ytd_cell_buffer_free_list.sv ytd_cell_buffer_free_list_proof_checker.sv ytd_cell_buffer_free_list_proof_bind.sv ytd_free_list_formal.sv
prep -top ytd_free_list_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/ram/ytd_ram_1r1w.sv
../../rtl/unit/ytd_cell_buffer_free_list.sv
../../rtl/assert/ytd_cell_buffer_free_list_proof_checker.sv
../../rtl/assert/ytd_cell_buffer_free_list_proof_bind.sv
ytd_free_list_formal.sv
