#!/usr/bin/env python3
# Receive robustness and fault recovery vector builders

"""gen_top_vectors.py adds RX_BUILDERS to its own table."""

RX_BUILDERS = {}
