#!/usr/bin/env python3
# Transmit, ARQ and statistics vector builders

"""gen_top_vectors.py adds TX_BUILDERS to its own table."""

TX_BUILDERS = {}
