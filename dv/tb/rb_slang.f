// slang waivers, each with its reason on the line above
