[tasks]
# longest first, as three run at once
deep_cover deep
deep_packets deep
framing
order
deep_links deep
packets
links
routes
cover
progress

[options]
links: mode bmc
links: depth 13
framing: mode bmc
framing: depth 10
packets: mode bmc
packets: depth 10
order: mode bmc
order: depth 11
routes: mode bmc
routes: depth 12
progress: mode bmc
progress: depth 12
cover: mode cover
cover: depth 10
deep_cover: mode cover
deep_cover: depth 11
deep_links: mode bmc
deep_links: depth 11
deep_packets: mode bmc
deep_packets: depth 11

[engines]
links: abc bmc3
framing: abc bmc3
packets: abc bmc3
order: abc bmc3
routes: abc bmc3
progress: abc bmc3
cover: smtbmc yices
deep_cover: smtbmc yices
deep_links: abc bmc3
deep_packets: abc bmc3

[script]
~deep: read_slang --top phk_formal_router -f dv/formal/files.f
deep_cover: read_slang --top phk_formal_router -G DEPTH=4 -f dv/formal/files.f
deep_links: read_slang --top phk_formal_router -G DEPTH=4 -f dv/formal/files.f
# local and west inputs only, so depth 11 fits the time limit
deep_packets: read_slang --top phk_formal_router -G DEPTH=4 -G ACTIVE_PORTS=5 -f dv/formal/files.f
prep -top phk_formal_router
flatten
links: select -set keep phk_formal_router/*credit_returned_once phk_formal_router/*send_within_credit phk_formal_router/*adaptive_head_atomic
links: chformal -assert -remove t:$check @keep %d
framing: select -set keep phk_formal_router/*head_opens_free_vc
framing: chformal -assert -remove t:$check @keep %d
packets: select -set keep phk_formal_router/*packet_not_interleaved
packets: chformal -assert -remove t:$check @keep %d
order: select -set keep phk_formal_router/*watch_in_order phk_formal_router/*tag_leaves_once phk_formal_router/*watch_bounded
order: chformal -assert -remove t:$check @keep %d
routes: select -set keep phk_formal_router/*head_port_legal phk_formal_router/*lookahead_route
routes: chformal -assert -remove t:$check @keep %d
progress: select -set keep phk_formal_router/*drain_progress
progress: chformal -assert -remove t:$check @keep %d
deep_cover: select -set keep phk_formal_router/gen_side_ram.*
deep_cover: chformal -cover -remove t:$check @keep %d
deep_links: select -set keep phk_formal_router/*credit_returned_once phk_formal_router/*send_within_credit phk_formal_router/*adaptive_head_atomic phk_formal_router/*watch_in_order phk_formal_router/*tag_leaves_once phk_formal_router/*watch_bounded
deep_links: chformal -assert -remove t:$check @keep %d
deep_packets: select -set keep phk_formal_router/*head_opens_free_vc phk_formal_router/*packet_not_interleaved phk_formal_router/*head_port_legal phk_formal_router/*lookahead_route
deep_packets: chformal -assert -remove t:$check @keep %d

[files]
rtl rtl
dv/formal dv/formal
