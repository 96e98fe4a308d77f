# The original and the copy with the fault are read into the libraries gold and gate, and the
# configuration ptg_book_report_pair places one in each instance of the miter.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# The fault reads the queue one place past its end, which slang gives as x. setundef turns every
# x into a value that is free in each cycle, so the faulty copy may load anything there.
[script]
read_slang --libmap book_report.map --top ptg_book_report_pair ptg_hash_pkg.sv ptg_pkg.sv ptg_book_pkg.sv ptg_book_report_miter.sv
prep -top ptg_book_report_miter
memory_map
opt_clean
setundef -anyseq

[files]
gold/ptg_prefetch_if.sv gold/rtl/if/ptg_prefetch_if.sv
gold/ptg_mul_sat.sv gold/rtl/ptg_mul_sat.sv
gold/ptg_book_report.sv gold/rtl/ptg_book_report.sv
gate/ptg_prefetch_if.sv gate/rtl/if/ptg_prefetch_if.sv
gate/ptg_mul_sat.sv gate/rtl/ptg_mul_sat.sv
gate/ptg_book_report.sv gate/rtl/ptg_book_report.sv
ptg_hash_pkg.sv gold/rtl/ptg_hash_pkg.sv
ptg_pkg.sv gold/rtl/ptg_pkg.sv
ptg_book_pkg.sv gold/rtl/ptg_book_pkg.sv
ptg_book_report_miter.sv gold/dv/mutants/equiv/ptg_book_report_miter.sv
book_report.map gold/dv/mutants/equiv/book_report.map
