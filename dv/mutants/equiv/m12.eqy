# Reset value 1 of stage_last_q in the compounding engine. The flop reaches the output
# queue only with stage_valid_q, and both are loaded by the same launch, so its reset
# value never reaches a port. Each side starts from its own reset state (sim -w). The
# queues are mapped to flops and the stage flags and the queue input stay unmatched, so
# that one partition holds them with the queue storage for PDR.
[gold]
read_slang -D SYNTHESIS --top ubf_compound rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv rtl/output/ubf_compound.sv
prep -top ubf_compound
memory_map */*storage_q*
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -w

[gate]
read_slang -D SYNTHESIS --top ubf_compound rtl/pkg/ubf_pkg.sv rtl/common/ubf_ram_1r1w.sv rtl/output/ubf_flop_fifo.sv rtl/output/ubf_compound_record.sv rtl/output/ubf_compound_reader.sv rtl/output/ubf_wall_filter.sv rtl/output/ubf_compound_lines.sv rtl/output/ubf_compound_doppler.sv mutant/rtl/output/ubf_compound.sv
prep -top ubf_compound
memory_map */*storage_q*
sim -clock clk -resetn rst_n -rstlen 2 -n 2 -w

[match *]
gold-nomatch stage_last_q
gold-nomatch stage_valid_q
gold-nomatch output_in*
gold-nomatch u_output_queue.data_i*
gold-nomatch u_output_queue.push_i

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr

# The bits of a net are proved together, so the proof runs as a few hundred partitions
# instead of one for every bit
[collect *]
join *
