[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top rzf_formal_replay_kt -I include -I commit --map-keyword-version 1364-2005+*.v commit/rzf_replay.v rzf_formal_replay_kt.sv
hierarchy -top rzf_formal_replay_kt
proc
flatten
opt_clean
select -set clear_mux w:u_mutant.g_replay.pass_kt_live %ci1:+$aldff[Q] %ci1:+$aldff[D] %ci1:+$mux[Y] t:$mux %i
select -assert-count 1 @clear_mux
select -assert-count 1 @clear_mux %ci1:+$mux[B] %ci1:+$mux[S] w:* %i
rename -enumerate -pattern mutant_clear_mux_% @clear_mux
connect -port mutant_clear_mux_0 B 1'1
prep -top rzf_formal_replay_kt
setundef -zero

[files]
rtl/include/
rtl/commit/
syn/formal/rzf_formal_replay_kt.sv
