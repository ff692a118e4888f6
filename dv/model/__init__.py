"""Transaction-level reference model of the Rapakivi-C2C agents, link and host fabric."""
