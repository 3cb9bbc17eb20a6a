# roller-sccc reference model
