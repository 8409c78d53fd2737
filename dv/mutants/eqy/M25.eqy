# The mutant widens an all-zero replication that is assigned to a narrower register
[gold]
read_slang -I @ROOT@/rtl @ROOT@/rtl/mcf_token_step.v @ROOT@/rtl/mcf_token_bucket.v @ROOT@/rtl/mcf_ingress_channel.v --top mcf_ingress_channel
prep -top mcf_ingress_channel
flatten

[gate]
read_slang -I @MUTANT@/rtl @MUTANT@/rtl/mcf_token_step.v @MUTANT@/rtl/mcf_token_bucket.v @MUTANT@/rtl/mcf_ingress_channel.v --top mcf_ingress_channel
prep -top mcf_ingress_channel
flatten

# Yosys's own induction, in process, proves the 520 partitions of the flattened
# channel in about a minute, where one solver process per partition took over 20
# minutes on a loaded machine
[strategy sat]
use sat
depth 2
