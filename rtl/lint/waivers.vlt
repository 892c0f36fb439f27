`verilator_config

// The ingress port enqueues by tag alone, and the generation travels on the grant bus
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ytd_admit_if.sv" -match "*resp_tag_id*"

// A record whose B is an error advances the ring like any other, and the writer counts the error
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/ytd_frame_if.sv" -match "*record_error*"
