# UNITS LAID OUT ALONE
# Each unit: its top module, parameters of that module, and the share of the
# core that its cells and macros fill.
PNR_UNITS = bank egress scheduler

# One cell buffer bank, 4,096 rows of 128 bits in RAM macros
PNR_TOP_bank = ytd_ram_1rw
PNR_PARAMETERS_bank = DEPTH=4096 WIDTH=128
PNR_UTILIZATION_bank = 30

# One of the dispatcher's eight egress engines
PNR_TOP_egress = ytd_egress_engine
PNR_PARAMETERS_egress =
PNR_UTILIZATION_egress = 50

PNR_TOP_scheduler = ytd_scheduler
PNR_PARAMETERS_scheduler =
PNR_UTILIZATION_scheduler = 50

# Reset input of each unit, none for the bank
PNR_RESET_bank =
PNR_RESET_egress = rst_n
PNR_RESET_scheduler = rst_n
