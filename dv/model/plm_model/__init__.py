# Palmira-FEC reference model
