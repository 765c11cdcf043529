# Lifford-PPS

Parallel packet switch core. See doc/.
