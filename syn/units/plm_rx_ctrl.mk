# Allow hold repair up to half the instances
# The pair and block tables leave 570 flops straight to the outputs, and the clock tree is about
# 45 ps deep at BC against the port latency of 130 ps, so nearly every output gets a hold buffer.
export PLM_MAX_BUFFER_PERCENT = 50
