tm_peer_loop.v
