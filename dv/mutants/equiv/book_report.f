../../../rtl/ptg_hash_pkg.sv
../../../rtl/ptg_pkg.sv
../../../rtl/ptg_book_pkg.sv
../../../rtl/if/ptg_prefetch_if.sv
../../../rtl/ptg_mul_sat.sv
../../../rtl/ptg_book_report.sv
ptg_book_report_equiv.sv
