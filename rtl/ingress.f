rtl/mcf_token_step.v
rtl/mcf_token_bucket.v
rtl/mcf_granule_allocator.v
rtl/mcf_ingress_channel.v
rtl/mcf_ingress.v
