# Memory encryption engine reference model
