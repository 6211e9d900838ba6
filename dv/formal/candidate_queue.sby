[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
# The frontend lacks $onehot, so the decoder is read with the equivalent mask test.
exec -- sed -e "s/[$]onehot(syndrome)/((syndrome != '0) \&\& ((syndrome \& (syndrome - 1'b1)) == '0))/" lul_secded_dec.sv > lul_secded_dec_rewritten.sv
read_slang -D SYNTHESIS lul_clock_gate_open.sv lul_pkg.sv lul_tmr_reg_single.sv lul_ram_1r1w.sv lul_secded_enc.sv lul_secded_dec_rewritten.sv lul_candidate_queue.sv lul_candidate_queue_formal.sv --top lul_candidate_queue_formal
prep -top lul_candidate_queue_formal

[files]
dv/formal/lul_clock_gate_open.sv
rtl/lul_pkg.sv
dv/formal/lul_tmr_reg_single.sv
rtl/prim/lul_ram_1r1w.sv
rtl/prim/lul_secded_enc.sv
rtl/prim/lul_secded_dec.sv
rtl/lul_candidate_queue.sv
dv/formal/lul_candidate_queue_formal.sv
