[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -USYNTHESIS -DFORMAL -DYTD_FORMAL_SIZES --top ytd_outstanding_formal ytd_pkg.sv ytd_result_writer_pkg.sv ytd_result_writer_fifo.sv ytd_result_writer_outstanding.sv ytd_result_writer_outstanding_proof_checker.sv ytd_result_writer_outstanding_proof_bind.sv ytd_outstanding_formal.sv
prep -top ytd_outstanding_formal

[files]
../../rtl/pkg/ytd_pkg.sv
../../rtl/unit/ytd_result_writer_pkg.sv
../../rtl/unit/ytd_result_writer_fifo.sv
../../rtl/unit/ytd_result_writer_outstanding.sv
../../rtl/assert/ytd_result_writer_outstanding_proof_checker.sv
../../rtl/assert/ytd_result_writer_outstanding_proof_bind.sv
ytd_outstanding_formal.sv
