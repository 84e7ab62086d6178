"""Transaction-level reference model of Jundiai-GNSS, written from doc/interface.rst and doc/loop.rst."""
