rtl/file_bank/esk_file_bank_sched.sv
rtl/file_bank/esk_file_bank_ram.sv
rtl/file_bank/esk_file_bank_rmw.sv
rtl/file_bank/esk_file_bank_bank.sv
rtl/file_bank/esk_file_bank_direct.sv
rtl/file_bank/esk_file_bank.sv
