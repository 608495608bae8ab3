// slang waivers, one option a line with its reason above it
