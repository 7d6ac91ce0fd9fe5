# Physical-layer reference model
