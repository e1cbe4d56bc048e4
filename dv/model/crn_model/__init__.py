# Caroni-LDPC reference model

from .code import Code, read_code, write_code, validate_words, RULE_TEXT
from .decoder import decode, decode_batch, plan_layers
from .encoder import encode, encode_info, information_bits, rate_match, syndrome
from . import colorder, construct, txn
