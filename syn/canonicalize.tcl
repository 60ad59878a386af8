# Synthesis hooks after reading the sources

# Map constant tables to logic
# The slang frontend reads the exp2, log2 and reciprocal tables as ROMs of up
# to 128 x 63 bits, and the flow rejects every memory over 4096 bits that is
# not a macro. Memories without a write port are therefore mapped to logic
# here, before that check, and RAMs are left to it.
memory_collect
memory_map {t:$mem_v2} r:WR_PORTS=0 %i
